// Memory port testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "Vtb.h"
#include "hr_unit.h"
#include "ref_mem_tags.h"

namespace {

constexpr int kWriters = 4;
constexpr int kReaders = 2;
constexpr int kTags = ref_mem_tags::kTags;
constexpr int kIds = 16;
constexpr int kWords = 8;
constexpr uint64_t kBeatBytes = 32;
constexpr uint64_t kPageBeats = 128;
constexpr uint32_t kWriteSlots = 32;
constexpr uint32_t kReadSlots = 64;
constexpr uint32_t kMaxBurst = 64;
constexpr uint64_t kCycleLimit = 3000000;
constexpr uint64_t kDrainLimit = 200000;
constexpr int kReadableLag = 4;
constexpr uint32_t kTagReport = 4;
constexpr uint32_t kIdReport = 4;
constexpr uint64_t kReadyMargin = 4;

// Cycles for which the writers and the memory are held before a cut, and after it until the memory goes on
constexpr uint64_t kCutHold = 1200;
constexpr uint64_t kCutRelease = 300;

constexpr std::array<uint32_t, kWriters> kWriterIds = {0, 1, 2, 4};
constexpr std::array<uint32_t, kReaders> kReaderIds = {2, 3};
constexpr std::array<const char *, kWriters> kWriterNames = {"cube", "raw", "doppler", "report"};
constexpr std::array<const char *, kReaders> kReaderNames = {"doppler", "angle"};

// Requirement figure for the ingest share at the default weights
constexpr double kIngestShareTarget = 0.60;

// Allowed excess over a weighted share while both sides saturate
// The weights set the split, so the favoured side may only exceed its weighted share by the
// balance left at the end of the run, well under one percent of these runs.
constexpr double kShareTolerance = 0.01;

enum Resp : uint32_t { kOkay = 0, kSlvErr = 2, kDecErr = 3 };

using Beat = std::array<uint32_t, kWords>;

uint32_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return uint32_t(value ^ (value >> 31));
}

Beat write_pattern(int writer, uint64_t seq, uint32_t beat) {
  Beat data;
  for (int word = 0; word < kWords; word++) {
    data[word] = mix((uint64_t(writer) << 60) ^ (seq << 12) ^ (uint64_t(beat) << 4) ^ word);
  }
  return data;
}

Beat read_pattern(uint64_t address) {
  Beat data;
  for (int word = 0; word < kWords; word++) data[word] = mix(0x5A5A000000000000ull ^ (address << 3) ^ word);
  return data;
}

// Bit fields of wide Verilator ports
template <typename Wide>
void put_wide(Wide &wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_wide(const Wide &wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    value |= uint64_t((wide[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

template <typename Scalar>
void put_scalar(Scalar &scalar, int lsb, int width, uint64_t value) {
  uint64_t mask = ((uint64_t{1} << width) - 1) << lsb;
  scalar = Scalar((uint64_t(scalar) & ~mask) | ((value << lsb) & mask));
}

template <typename Scalar>
uint64_t get_scalar(Scalar scalar, int lsb, int width) {
  return (uint64_t(scalar) >> lsb) & ((uint64_t{1} << width) - 1);
}

// Weighted round robin of the interface rules, in beats, with the balance at zero after reset
// While both classes request, the balance holds the lead of class 0 in weighted beats. Class 1 is
// granted once that lead reaches the class 0 weight times the longest burst, and class 0
// otherwise. A weight of 0 counts as 1, and a class granted alone is not charged.
// A change of either weight clears the balance after the grant of that cycle.
struct WrrReference {
  int64_t balance = 0;
  std::array<unsigned, 2> last_weight{};

  unsigned grant(bool enable, unsigned request, std::array<unsigned, 2> beats,
                 std::array<unsigned, 2> weight) {
    int64_t first = weight[0] == 0 ? 1 : weight[0];
    int64_t second = weight[1] == 0 ? 1 : weight[1];
    unsigned granted = 0;
    if (enable) granted = request != 3 ? request : balance >= first * kMaxBurst ? 2 : 1;
    if (weight != last_weight) {
      balance = 0;
    } else if (enable && request == 3) {
      balance += granted == 1 ? second * beats[0] : -first * beats[1];
    }
    last_weight = weight;
    return granted;
  }
};

// Worst shortfall of the ingest class against its weighted share over every window of a run
// The lead adds the post weight per ingest beat and takes the ingest weight per post beat. Its
// largest fall below an earlier value of the same run, divided by the sum of the weights, is the
// largest number of beats by which any window of the run falls short of the ingest share.
struct ShareWindows {
  int64_t ingest_weight = 1;
  int64_t post_weight = 1;
  int64_t lead = 0;
  int64_t peak = 0;
  int64_t worst_fall = 0;
  uint64_t runs = 0;
  uint64_t bursts = 0;

  void start(unsigned ingest, unsigned post) {
    ingest_weight = ingest == 0 ? 1 : ingest;
    post_weight = post == 0 ? 1 : post;
    worst_fall = 0;
    runs = 0;
    bursts = 0;
    restart();
  }

  void restart() {
    lead = 0;
    peak = 0;
    runs++;
  }

  void add(bool ingest, unsigned beats) {
    lead += ingest ? post_weight * beats : -ingest_weight * beats;
    worst_fall = std::max(worst_fall, peak - lead);
    peak = std::max(peak, lead);
    bursts++;
  }

  double shortfall() const { return double(worst_fall) / double(ingest_weight + post_weight); }

  // The interface rule allows less than one burst of the longest length
  bool within_rule() const { return worst_fall < int64_t(kMaxBurst) * (ingest_weight + post_weight); }
};

// One test phase
struct Phase {
  const char *name;
  uint64_t cycles;
  bool reset_first;
  // Memory model
  uint32_t latency;
  uint32_t jitter;
  double aw_ready;
  double w_grant;
  double b_offer;
  double ar_ready;
  double r_grant;
  bool reorder;
  double write_error;
  double read_error;
  // Requesters
  std::array<bool, kWriters> writer_on;
  std::array<uint32_t, kWriters> min_beats;
  std::array<uint32_t, kWriters> max_beats;
  std::array<bool, kReaders> reader_on;
  uint32_t read_min_beats;
  uint32_t read_max_beats;
  double gap;
  double rd_ready;
  uint32_t segment_min;
  uint32_t segment_max;
  // Registers
  uint32_t ingest_weight;
  uint32_t post_weight;
  uint32_t doppler_weight;
  uint32_t angle_weight;
  uint32_t ingest_slots;
  // Checks and events
  double share_min;       // ingest share of W beats to reach, 0 for none
  double read_share_min;  // Doppler share of AR beats to reach, 0 for none
  double share_max;       // ingest share not to exceed while both classes saturate, 0 for none
  double read_share_max;  // Doppler share not to exceed while both saturate, 0 for none
  bool window_check;      // check the ingest share over every window in which ingest is ready
  uint64_t seed_offset;   // restart the stimulus at the bench seed plus this, 0 to go on
  bool expect_limits;     // both outstanding limits must be reached
  uint32_t resets;        // resets in mid-traffic
  bool abort;             // abort in mid-traffic
  bool cut;               // hold the writers mid-burst and the memory before the abort, then cut as a fence does
  uint32_t cut_rotation;  // shifts the hold of each writer
  double stray;           // chance per cycle of a response on an ID with nothing outstanding on the bus
  bool stray_waiting;     // strays on both channels must meet an address of their ID waiting
};

struct WriteBurst {
  uint64_t address = 0;
  uint32_t beats = 0;
  uint64_t seq = 0;
  uint32_t tag = 0;
  bool cmd_sent = false;
  uint32_t beats_sent = 0;
  uint64_t cmd_cycle = 0;
  bool zero = false;
};

// What a writer holds back before a cut: nothing, its beats, its commands, or the second half of each burst
enum class Hold { kNone, kBeats, kCommands, kHalf };
constexpr std::array<const char *, 4> kHoldNames = {"nothing", "beats", "commands", "second halves"};

enum class Segment { kOpening, kSending, kClosing, kDone };

struct Writer {
  uint64_t base = 0;
  uint64_t next_seq = 0;
  std::deque<WriteBurst> gen;
  std::deque<WriteBurst> issued;
  std::deque<WriteBurst> awaiting_b;
  bool cmd_on = false;
  uint64_t cmd_seq = 0;
  bool beat_on = false;
  uint64_t beat_seq = 0;
  Segment segment = Segment::kOpening;
  uint32_t segment_tag = 0;
  uint32_t segment_left = 0;
  uint32_t close_delay = 0;
  uint32_t next_group = 0;
  bool tag_toggle = false;
  bool tag_chosen = false;
  bool draining = false;
  uint64_t segments = 0;
  std::map<uint64_t, uint64_t> data_cycle;  // cycle of the last beat, by sequence number
  Hold hold = Hold::kNone;
  bool fence = false;  // finishing begun bursts with zero beats, offered in every cycle
};

struct ReadBurst {
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t received = 0;
  bool ar_seen = false;
  std::vector<uint32_t> resp;
};

struct Reader {
  uint64_t base = 0;
  bool cmd_on = false;
  ReadBurst cmd;
  std::deque<ReadBurst> issued;
  bool draining = false;
};

struct AwRecord {
  int writer;
  WriteBurst burst;
};

struct BRecord {
  uint64_t due;
  uint32_t resp;
  uint64_t order;
};

struct RRecord {
  ReadBurst burst;
  uint32_t sent;
  uint64_t due;
  uint64_t order;
};

class Bench {
 public:
  explicit Bench(uint64_t seed)
      : top_(new Vtb), checker_("mem_port", kCycleLimit), random_(seed), seed_(seed) {}

  int run(const std::vector<Phase> &phases) {
    tags_.reset();
    reset(6);
    check_arbiter(30000);
    for (const Phase &phase : phases) run_phase(phase);
    report_cuts();
    top_->final();
    return checker_.finish();
  }

 private:
  // ---------------------------------------------------------------------------
  // Clocking and reset

  void idle_inputs() {
    top_->abort_active = 0;
    top_->wr_cmd_valid = 0;
    top_->wr_beat_valid = 0;
    top_->rd_cmd_valid = 0;
    top_->rd_beat_ready = 0;
    top_->tag_close_valid = 0;
    top_->tag_open = 0;
    top_->m_axi_awready = 0;
    top_->m_axi_wready = 0;
    top_->m_axi_bvalid = 0;
    top_->m_axi_arready = 0;
    top_->m_axi_rvalid = 0;
  }

  // Check that no handshake is open while reset is low
  void check_closed_in_reset() {
    bool closed = !top_->m_axi_awvalid && !top_->m_axi_wvalid && !top_->m_axi_arvalid && !top_->m_axi_rready &&
                  !top_->m_axi_bready && top_->wr_cmd_ready == 0 && top_->wr_beat_ready == 0 &&
                  top_->rd_cmd_ready == 0 && top_->rd_beat_valid == 0 && top_->tag_readable == 0;
    checker_.check(closed, "cycle %llu: a valid or ready is high in reset", (unsigned long long)cycle_);
  }

  // Reset the port together with the memory and requester models
  // Requesters keep driving in the first cycle after reset, so that access is tested too.
  void reset(int cycles) {
    idle_inputs();
    port_abort_ = false;
    report_known_ = false;
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    check_closed_in_reset();
    for (int i = 0; i < cycles; i++) {
      top_->clk = 0;
      top_->eval();
      check_closed_in_reset();
      top_->clk = 1;
      top_->eval();
      cycle_++;
      checker_.count_cycle();
      check_closed_in_reset();
    }
    top_->clk = 0;
    top_->eval();
    top_->rst_n = 1;
    clear_models();
    tags_.reset();
    readable_since_.fill(0);
    zero_since_.fill(0);
    offer_now_ = true;
  }

  void clear_models() {
    for (Writer &writer : writers_) {
      writer.gen.clear();
      writer.issued.clear();
      writer.awaiting_b.clear();
      writer.data_cycle.clear();
      writer.cmd_on = false;
      writer.beat_on = false;
      writer.segment = writer.draining ? Segment::kDone : Segment::kOpening;
    }
    for (Reader &reader : readers_) {
      reader.cmd_on = false;
      reader.issued.clear();
    }
    aw_wait_.clear();
    w_groups_.clear();
    w_group_open_ = false;
    for (auto &queue : b_queue_) queue.clear();
    for (auto &queue : r_queue_) queue.clear();
    b_on_ = false;
    r_on_ = false;
    b_stray_ = false;
    r_stray_ = false;
    aw_open_.fill(0);
    for (auto &queue : write_errors_) queue.clear();
    read_errors_.fill(0);
    axi_writes_ = 0;
    axi_reads_ = 0;
    axi_post_writes_ = 0;
    memory_.clear();
    image_.clear();
    last_b_due_.fill(0);
    last_r_due_.fill(0);
  }

  // ---------------------------------------------------------------------------
  // Phase control

  void run_phase(const Phase &phase) {
    phase_ = phase;
    uint64_t seed = phase.seed_offset != 0 ? seed_ + phase.seed_offset : 0;
    if (seed != 0) random_ = hr_unit::Random(seed);
    checker_.progress("phase %s: %llu cycles, latency %u, W grant %.2f, R grant %.2f, weights %u:%u and %u:%u, "
                      "%u ingest slots, stimulus seed %llu (0 for the running one)",
                      phase.name, (unsigned long long)phase.cycles, phase.latency, phase.w_grant, phase.r_grant,
                      phase.ingest_weight, phase.post_weight, phase.doppler_weight, phase.angle_weight,
                      phase.ingest_slots, (unsigned long long)seed);
    top_->cfg_ingest_weight = phase.ingest_weight;
    top_->cfg_post_weight = phase.post_weight;
    top_->cfg_doppler_weight = phase.doppler_weight;
    top_->cfg_angle_weight = phase.angle_weight;
    top_->cfg_ingest_slots = phase.ingest_slots;
    for (int w = 0; w < kWriters; w++) {
      writers_[w].draining = !phase.writer_on[w];
      writers_[w].base = (uint64_t(w + 1) << 32) + (uint64_t(random_.bits(8)) << 20);
      if (writers_[w].segment == Segment::kDone && phase.writer_on[w]) writers_[w].segment = Segment::kOpening;
    }
    for (int r = 0; r < kReaders; r++) {
      readers_[r].draining = !phase.reader_on[r];
      readers_[r].base = 0x8000000000ull + (uint64_t(r) << 28);
    }
    if (phase.reset_first) reset(4);
    share_beats_.fill(0);
    read_share_beats_.fill(0);
    windows_.start(phase.ingest_weight, phase.post_weight);
    max_writes_ = 0;
    max_reads_ = 0;
    max_post_writes_ = 0;
    strays_b_.fill(0);
    strays_r_.fill(0);
    measuring_ = true;

    // Pick the cycles of resets and of the abort
    std::vector<uint64_t> reset_cycles;
    for (uint32_t i = 0; i < phase.resets; i++) {
      reset_cycles.push_back((i + 1) * phase.cycles / (phase.resets + 1) + random_.below(500));
    }
    uint64_t abort_cycle = phase.abort ? phase.cycles / 2 + random_.below(1000) : ~0ull;
    uint64_t cut_start = phase.cut ? abort_cycle - kCutHold : ~0ull;

    uint64_t start = cycle_;
    for (uint64_t n = 0; n < phase.cycles; n++) {
      if (std::find(reset_cycles.begin(), reset_cycles.end(), n) != reset_cycles.end()) {
        int length = 1 + int(random_.below(8));
        checker_.progress("phase %s: reset for %d cycles with %u writes and %u reads outstanding", phase.name,
                          length, axi_writes_, axi_reads_);
        reset(length);
      }
      // Stall the read requesters before the abort so that read data waits in the port
      stall_readers_ = abort_cycle != ~0ull && n + 40 >= abort_cycle && n < abort_cycle;
      // Hold the report writer's responses before the abort, so that they return on its edge
      hold_report_b_ = abort_cycle != ~0ull && n + 1500 >= abort_cycle && n < abort_cycle;
      if (n == cut_start) start_cut();
      if (n == abort_cycle) run_abort();
      step();
      if ((cycle_ - start) % 20000 == 0) {
        checker_.progress("phase %s: cycle %llu, %llu write bursts and %llu read bursts done, %u writes and %u "
                          "reads outstanding",
                          phase.name, (unsigned long long)(cycle_ - start), (unsigned long long)writes_done_,
                          (unsigned long long)reads_done_, axi_writes_, axi_reads_);
      }
    }
    measuring_ = false;
    report_share();
    drain();
    finish_phase();
  }

  // Stop new traffic and wait until every request has completed
  void drain() {
    for (Writer &writer : writers_) writer.draining = true;
    for (Reader &reader : readers_) reader.draining = true;
    uint64_t start = cycle_;
    while (!all_done()) {
      step();
      if (cycle_ - start > kDrainLimit) {
        checker_.check(false, "phase %s: drain did not finish in %llu cycles", phase_.name,
                       (unsigned long long)kDrainLimit);
        return;
      }
    }
    // Let the registered status settle
    for (int i = 0; i < 8; i++) step();
  }

  bool all_done() const {
    for (const Writer &writer : writers_) {
      if (!writer.gen.empty() || !writer.issued.empty() || !writer.awaiting_b.empty() || writer.cmd_on ||
          writer.beat_on || writer.segment == Segment::kClosing || writer.segment == Segment::kSending) {
        return false;
      }
    }
    for (const Reader &reader : readers_) {
      if (reader.cmd_on || !reader.issued.empty()) return false;
    }
    if (b_stray_ || r_stray_) return false;
    return top_->idle;
  }

  void finish_phase() {
    checker_.check(top_->idle, "phase %s: port not idle after draining", phase_.name);
    checker_.check(top_->writes_outstanding == 0 && top_->reads_outstanding == 0 &&
                       top_->post_writes_outstanding == 0,
                   "phase %s: outstanding counts %u, %u, %u after draining", phase_.name, top_->writes_outstanding,
                   top_->reads_outstanding, top_->post_writes_outstanding);
    for (int id = 0; id < kIds; id++) {
      checker_.check(write_errors_[id].empty(), "phase %s: %zu write errors of ID %d never reported", phase_.name,
                     write_errors_[id].size(), id);
      checker_.check(read_errors_[id] == 0, "phase %s: %u read errors of ID %d never reported", phase_.name,
                     read_errors_[id], id);
    }
    checker_.check(aw_wait_.empty() && w_groups_.empty(), "phase %s: %zu addresses and %zu data bursts unmatched",
                   phase_.name, aw_wait_.size(), w_groups_.size());
    for (int tag = 0; tag < kTags; tag++) {
      checker_.check(tags_.count(tag) == 0, "phase %s: tag %d keeps %u writes", phase_.name, tag, tags_.count(tag));
      bool readable = (top_->tag_readable >> tag) & 1;
      checker_.check(readable == tags_.readable(tag), "phase %s: tag %d readable %d, expected %d", phase_.name, tag,
                     readable, tags_.readable(tag));
    }

    // Compare every written byte with the image of accepted bursts
    uint64_t mismatches = 0;
    for (const auto &[address, data] : image_) {
      auto found = memory_.find(address);
      if (found == memory_.end() || found->second != data) mismatches++;
    }
    for (const auto &[address, data] : memory_) {
      if (image_.find(address) == image_.end()) mismatches++;
    }
    checker_.check(mismatches == 0, "phase %s: %llu of %zu beat addresses differ from the expected image",
                   phase_.name, (unsigned long long)mismatches, image_.size());
    checker_.progress("phase %s: done, %zu beat addresses written and compared, most outstanding %u writes (%u post) "
                      "and %u reads, %llu tags opened so far",
                      phase_.name, image_.size(), max_writes_, max_post_writes_, max_reads_,
                      (unsigned long long)(writers_[0].segments + writers_[1].segments + writers_[2].segments +
                                           writers_[3].segments));
    if (phase_.stray > 0) {
      checker_.progress("phase %s: stray responses dropped: %llu B (%llu with the ID's address waiting), %llu R "
                        "(%llu with the ID's address waiting)",
                        phase_.name, (unsigned long long)strays_b_[0], (unsigned long long)strays_b_[1],
                        (unsigned long long)strays_r_[0], (unsigned long long)strays_r_[1]);
      checker_.check(strays_b_[0] > 0 && strays_r_[0] > 0, "phase %s: no stray B or no stray R taken", phase_.name);
      if (phase_.stray_waiting) {
        checker_.check(strays_b_[1] > 0 && strays_r_[1] > 0,
                       "phase %s: no stray B or no stray R met an address of its ID waiting", phase_.name);
      }
    }
    if (phase_.expect_limits) {
      checker_.check(max_writes_ == kWriteSlots, "phase %s: at most %u writes outstanding, expected %u",
                     phase_.name, max_writes_, kWriteSlots);
      checker_.check(max_reads_ == kReadSlots, "phase %s: at most %u reads outstanding, expected %u", phase_.name,
                     max_reads_, kReadSlots);
    }
  }

  void report_share() {
    uint64_t doppler = read_share_beats_[0];
    uint64_t angle = read_share_beats_[1];
    if (doppler + angle != 0) {
      double read_share = double(doppler) / double(doppler + angle);
      checker_.progress("phase %s: AR beats doppler %llu, angle %llu, doppler share %.4f", phase_.name,
                        (unsigned long long)doppler, (unsigned long long)angle, read_share);
      if (phase_.read_share_min > 0) {
        checker_.check(read_share >= phase_.read_share_min, "phase %s: Doppler read share %.4f below %.4f",
                       phase_.name, read_share, phase_.read_share_min);
      }
      if (phase_.read_share_max > 0) {
        checker_.check(read_share <= phase_.read_share_max, "phase %s: Doppler read share %.4f above %.4f",
                       phase_.name, read_share, phase_.read_share_max);
      }
    }
    uint64_t ingest = share_beats_[0] + share_beats_[1];
    uint64_t post = share_beats_[2] + share_beats_[3];
    if (ingest + post == 0) return;
    double share = double(ingest) / double(ingest + post);
    checker_.progress("phase %s: W beats by address cube %llu, raw %llu, doppler %llu, report %llu, ingest share %.4f",
                      phase_.name, (unsigned long long)share_beats_[0], (unsigned long long)share_beats_[1],
                      (unsigned long long)share_beats_[2], (unsigned long long)share_beats_[3], share);
    if (phase_.share_min > 0) {
      checker_.check(share >= phase_.share_min, "phase %s: ingest share %.4f below %.4f", phase_.name, share,
                     phase_.share_min);
    }
    if (phase_.window_check) {
      checker_.progress("phase %s: %llu bursts in %llu windows of ingest ready at every post grant, worst window "
                        "%.2f beats short of the ingest share",
                        phase_.name, (unsigned long long)windows_.bursts, (unsigned long long)windows_.runs,
                        windows_.shortfall());
      checker_.check(windows_.bursts > 0, "phase %s: no burst in a window of ingest ready", phase_.name);
      checker_.check(windows_.within_rule(), "phase %s: a window falls %.2f beats short of the ingest share, "
                     "%u or more", phase_.name, windows_.shortfall(), kMaxBurst);
    }
    if (phase_.share_max > 0) {
      checker_.check(share <= phase_.share_max, "phase %s: ingest share %.4f above %.4f", phase_.name, share,
                     phase_.share_max);
    }
  }

  // Every writer must have been cut mid-burst, and every shape of cut must have occurred
  void report_cuts() {
    checker_.progress("cuts: %llu, %llu, %llu and %llu bursts of the cube, raw, Doppler and report writers, %llu "
                      "with only the command, %llu with beats ahead of it, %llu with both, %llu offers taken back",
                      (unsigned long long)cuts_[0], (unsigned long long)cuts_[1], (unsigned long long)cuts_[2],
                      (unsigned long long)cuts_[3], (unsigned long long)cut_kinds_[0],
                      (unsigned long long)cut_kinds_[1], (unsigned long long)cut_kinds_[2],
                      (unsigned long long)cut_kinds_[3]);
    for (int w = 0; w < kWriters; w++) {
      checker_.check(cuts_[w] > 0, "cuts: the %s writer was never cut mid-burst", kWriterNames[w]);
    }
    for (int kind = 0; kind < 4; kind++) {
      checker_.check(cut_kinds_[kind] > 0, "cuts: no cut of shape %d", kind);
    }
  }

  // Hold each writer and the memory so that the abort finds bursts cut at different points
  void start_cut() {
    for (int w = 0; w < kWriters; w++) {
      writers_[w].hold = phase_.cut_rotation < 4 ? Hold((w + phase_.cut_rotation) % 4) : Hold::kNone;
    }
    memory_held_ = true;
    checker_.progress("phase %s: memory held, writers hold back %s, %s, %s and %s", phase_.name,
                      kHoldNames[int(writers_[0].hold)], kHoldNames[int(writers_[1].hold)],
                      kHoldNames[int(writers_[2].hold)], kHoldNames[int(writers_[3].hold)]);
  }

  // Cut each writer's streams at the port's abort as a write fence does
  // A burst of which the port holds nothing is dropped, with any command or beat of it still
  // offered taken back. Every other burst is finished at once, its command first if the port lacks
  // it and zero beats for the rest.
  void cut_writers() {
    std::array<uint32_t, 4> kinds{};
    for (int w = 0; w < kWriters; w++) {
      Writer &writer = writers_[w];
      std::deque<WriteBurst> begun;
      for (WriteBurst burst : writer.gen) {
        if (!burst.cmd_sent && burst.beats_sent == 0) {
          bool offered =
              (writer.cmd_on && writer.cmd_seq == burst.seq) || (writer.beat_on && writer.beat_seq == burst.seq);
          kinds[3] += offered;
          continue;
        }
        if (burst.cmd_sent && burst.beats_sent == 0) kinds[0]++;
        if (!burst.cmd_sent) kinds[1]++;
        if (burst.cmd_sent && burst.beats_sent > 0) kinds[2]++;
        cuts_[w]++;
        burst.zero = true;
        begun.push_back(burst);
      }
      writer.gen = begun;
      if (writer.cmd_on && find_gen(writer, writer.cmd_seq) == nullptr) writer.cmd_on = false;
      if (writer.beat_on && find_gen(writer, writer.beat_seq) == nullptr) writer.beat_on = false;
      writer.hold = Hold::kNone;
      writer.fence = true;
    }
    for (int kind = 0; kind < 4; kind++) cut_kinds_[kind] += kinds[kind];
    checker_.progress("phase %s: cut %u bursts with only the command taken, %u with beats ahead of the command and "
                      "%u with the command and some beats, and took back %u offers of bursts not begun",
                      phase_.name, kinds[0], kinds[1], kinds[2], kinds[3]);
  }

  // Abort in mid-traffic and wait for the port to empty
  void run_abort() {
    checker_.progress("phase %s: abort with %u writes and %u reads outstanding", phase_.name, axi_writes_,
                      axi_reads_);
    top_->abort_active = 1;
    abort_raised_ = cycle_;
    release_report_b_ = true;
    if (!phase_.cut) {
      for (Writer &writer : writers_) {
        // Drop bursts not yet started and finish the others, including any offered this cycle
        std::deque<WriteBurst> started;
        for (const WriteBurst &burst : writer.gen) {
          bool offered =
              (writer.cmd_on && writer.cmd_seq == burst.seq) || (writer.beat_on && writer.beat_seq == burst.seq);
          if (burst.cmd_sent || burst.beats_sent > 0 || offered) started.push_back(burst);
        }
        writer.gen = started;
      }
    }
    for (Writer &writer : writers_) writer.draining = true;
    for (Reader &reader : readers_) reader.draining = true;
    bool aw_before = top_->m_axi_awvalid;
    bool ar_before = top_->m_axi_arvalid;
    uint32_t new_aw = 0;
    uint32_t new_ar = 0;
    uint64_t start = cycle_;
    int steps = 0;
    for (;;) {
      // Cut the writers in the first cycle of the port's abort, and release the memory later
      if (phase_.cut && steps == 1) cut_writers();
      if (phase_.cut && cycle_ - start == kCutRelease) memory_held_ = false;
      step();
      // No new address may be presented after the first cycle of the port's abort, which comes
      // one cycle after its input rose. An address that follows a taken one in the next cycle is
      // new too.
      bool aw_taken = aw_before && top_->m_axi_awready;
      bool ar_taken = ar_before && top_->m_axi_arready;
      if (steps >= 2) {
        if (top_->m_axi_awvalid && (!aw_before || aw_taken)) new_aw++;
        if (top_->m_axi_arvalid && (!ar_before || ar_taken)) new_ar++;
      }
      steps++;
      aw_before = top_->m_axi_awvalid;
      ar_before = top_->m_axi_arvalid;
      bool writers_quiet = true;
      for (const Writer &writer : writers_) {
        if (!writer.gen.empty() || writer.cmd_on || writer.beat_on) writers_quiet = false;
      }
      bool readers_quiet = !readers_[0].cmd_on && !readers_[1].cmd_on;
      if (writers_quiet && readers_quiet && top_->idle && axi_writes_ == 0 && axi_reads_ == 0) break;
      if (cycle_ - start > kDrainLimit) {
        checker_.check(false, "abort did not finish in %llu cycles", (unsigned long long)kDrainLimit);
        break;
      }
    }
    checker_.check(new_aw == 0 && new_ar == 0, "abort: %u addresses and %u reads presented after it rose", new_aw,
                   new_ar);
    release_report_b_ = false;
    report_known_ = false;
    checker_.progress("phase %s: report responses taken in the cycle of the abort input %u, in the cycle after %u",
                      phase_.name, report_edge_[0], report_edge_[1]);
    checker_.check(report_edge_[0] > 0 && report_edge_[1] > 0,
                   "abort: no report response on one of the edges of the abort");
    checker_.progress("phase %s: abort done after %llu cycles", phase_.name, (unsigned long long)(cycle_ - start));
    checker_.check(aw_wait_.empty() && w_groups_.empty(), "abort: %zu addresses and %zu data bursts unmatched",
                   aw_wait_.size(), w_groups_.size());
    for (int id = 0; id < kIds; id++) {
      checker_.check(b_queue_[id].empty() && r_queue_[id].empty(), "abort: responses of ID %d still queued", id);
    }

    // Forget dropped bursts and reads, then restart as after a new frame start
    for (Writer &writer : writers_) {
      writer.issued.clear();
      writer.data_cycle.clear();
      checker_.check(writer.awaiting_b.empty(), "abort: writer keeps writes without response");
    }
    for (Reader &reader : readers_) reader.issued.clear();
    tags_.clear_counts();
    memory_.clear();
    image_.clear();
    top_->abort_active = 0;
    memory_held_ = false;

    // Restart the requesters with the port's abort flop, as every unit's copy falls in the same cycle
    step();
    for (int w = 0; w < kWriters; w++) {
      writers_[w].draining = !phase_.writer_on[w];
      writers_[w].segment = Segment::kOpening;
      writers_[w].hold = Hold::kNone;
      writers_[w].fence = false;
    }
    for (int r = 0; r < kReaders; r++) readers_[r].draining = !phase_.reader_on[r];
  }

  // ---------------------------------------------------------------------------
  // Arbiter alone

  // Drive the lone arbiter from reset with random requests, bursts and weights
  // Both classes request in most cycles and the weights change every 400 cycles, so the balance
  // crosses the turn of class 1 many times and is cleared with every change. The share windows
  // restart at each change and at each grant of class 1 alone.
  void check_arbiter(uint64_t cycles) {
    WrrReference reference;
    ShareWindows windows;
    double worst_shortfall = 0;
    hr_unit::Random random(0x77727272);
    std::array<unsigned, 2> weight{};
    uint64_t mismatches = 0;
    checker_.progress("arbiter: %llu cycles against the weighted round-robin reference", (unsigned long long)cycles);
    for (uint64_t cycle = 0; cycle < cycles; cycle++) {
      if (cycle % 400 == 0) {
        for (unsigned &value : weight) value = random.chance(0.1) ? 0 : 1 + random.below(random.chance(0.5) ? 8 : 255);
        checker_.check(windows.within_rule(), "arbiter cycle %llu: a window falls %.2f beats short of the share",
                       (unsigned long long)cycle, windows.shortfall());
        worst_shortfall = std::max(worst_shortfall, windows.shortfall());
        windows.start(weight[0], weight[1]);
      }
      bool enable = cycle < 64 || random.chance(0.9);
      unsigned request = random.chance(0.7) ? 3 : static_cast<unsigned>(random.bits(2));
      std::array<unsigned, 2> beats{};
      for (unsigned &value : beats) value = 1 + random.below(random.chance(0.5) ? 4 : kMaxBurst);
      top_->wrr_enable = enable;
      top_->wrr_request = request;
      top_->wrr_beats_minus_one = (beats[0] - 1) | (beats[1] - 1) << 6;
      top_->wrr_weight = weight[0] | weight[1] << 8;
      top_->clk = 0;
      top_->eval();
      unsigned expected = reference.grant(enable, request, beats, weight);
      if (top_->wrr_grant != expected && mismatches++ < 10) {
        checker_.check(false, "arbiter cycle %llu: grant %u, expected %u, balance %lld after it",
                       (unsigned long long)cycle, (unsigned)top_->wrr_grant, expected,
                       (long long)reference.balance);
      }

      // Count the grant in the share windows, except in the cycle of a weight change
      unsigned granted = top_->wrr_grant;
      if (cycle % 400 != 0 && granted == 1 && (request & 1)) windows.add(true, beats[0]);
      if (cycle % 400 != 0 && granted == 2 && request == 3) windows.add(false, beats[1]);
      if (granted == 2 && request == 2) windows.restart();
      top_->clk = 1;
      top_->eval();
      cycle_++;
      checker_.count_cycle();
    }
    checker_.check(mismatches == 0, "arbiter: %llu grants differ from the reference", (unsigned long long)mismatches);
    checker_.check(windows.within_rule(), "arbiter: a window falls %.2f beats short of the share", windows.shortfall());
    worst_shortfall = std::max(worst_shortfall, windows.shortfall());
    checker_.progress("arbiter: worst window %.2f beats short of the weighted share", worst_shortfall);
    top_->wrr_request = 0;
  }

  // ---------------------------------------------------------------------------
  // One cycle

  void step() {
    top_->tag_open = 0;
    top_->tag_close_valid = 0;
    for (int w = 0; w < kWriters; w++) drive_writer(w);
    for (int r = 0; r < kReaders; r++) drive_reader(r);
    drive_memory();
    offer_now_ = false;
    top_->clk = 0;
    top_->eval();

    // Offer no read data while an abort runs, which the port takes one cycle after its input
    if (port_abort_) {
      checker_.check(top_->rd_beat_valid == 0, "cycle %llu: read data offered during abort",
                     (unsigned long long)cycle_);
    }

    // Sample the handshakes of this cycle
    std::array<bool, kWriters> cmd_fire{};
    std::array<bool, kWriters> beat_fire{};
    std::array<bool, kReaders> rd_cmd_fire{};
    std::array<bool, kReaders> rd_beat_fire{};
    for (int w = 0; w < kWriters; w++) {
      cmd_fire[w] = ((top_->wr_cmd_valid & top_->wr_cmd_ready) >> w) & 1;
      beat_fire[w] = ((top_->wr_beat_valid & top_->wr_beat_ready) >> w) & 1;
    }
    for (int r = 0; r < kReaders; r++) {
      rd_cmd_fire[r] = ((top_->rd_cmd_valid & top_->rd_cmd_ready) >> r) & 1;
      rd_beat_fire[r] = ((top_->rd_beat_valid & top_->rd_beat_ready) >> r) & 1;
      if (rd_beat_fire[r]) take_read_beat(r);
    }
    bool aw_fire = top_->m_axi_awvalid && top_->m_axi_awready;
    bool w_fire = top_->m_axi_wvalid && top_->m_axi_wready;
    bool b_fire = top_->m_axi_bvalid && top_->m_axi_bready;
    const bool port_abort = port_abort_;
    const bool abort_input = top_->abort_active;
    bool ar_fire = top_->m_axi_arvalid && top_->m_axi_arready;
    bool r_fire = top_->m_axi_rvalid && top_->m_axi_rready;
    uint32_t aw_id = top_->m_axi_awid;
    uint64_t aw_address = top_->m_axi_awaddr;
    uint32_t aw_len = top_->m_axi_awlen;
    Beat w_data;
    for (int word = 0; word < kWords; word++) w_data[word] = top_->m_axi_wdata[word];
    bool w_last = top_->m_axi_wlast;
    uint32_t ar_id = top_->m_axi_arid;
    const bool aw_waiting = top_->m_axi_awvalid;
    const bool ar_waiting = top_->m_axi_arvalid;
    uint64_t ar_address = top_->m_axi_araddr;
    uint32_t ar_len = top_->m_axi_arlen;
    check_error_pulses();
    uint64_t open_mask = top_->tag_open;
    uint32_t close_valid = top_->tag_close_valid;
    uint32_t close_tags = top_->tag_close_tag;

    top_->clk = 1;
    top_->eval();
    cycle_++;
    checker_.count_cycle();

    // Apply this cycle's events to the models
    for (int tag = 0; tag < kTags; tag++) {
      if ((open_mask >> tag) & 1) {
        checker_.check(tags_.count(tag) == 0, "tag %d opened with %u writes counted", tag, tags_.count(tag));
        tags_.open(tag);
      }
    }
    for (int w = 0; w < kWriters; w++) {
      if ((close_valid >> w) & 1) tags_.close(int(get_scalar(close_tags, 6 * w, 6)));
      if (cmd_fire[w]) accept_cmd(w);
      if (beat_fire[w]) accept_beat(w);
    }
    for (int r = 0; r < kReaders; r++) {
      if (rd_cmd_fire[r]) accept_read_cmd(r);
    }
    if (aw_fire) memory_aw(aw_id, aw_address, aw_len);
    if (w_fire) memory_w(w_data, w_last);
    port_abort_ = abort_input;
    if (b_fire && b_stray_) {
      take_stray(b_on_, b_stray_, strays_b_, aw_waiting && aw_id == b_id_);
    } else if (b_fire) {
      memory_b_done(port_abort);
    }
    if (ar_fire) memory_ar(ar_id, ar_address, ar_len);
    if (r_fire && r_stray_) {
      take_stray(r_on_, r_stray_, strays_r_, ar_waiting && ar_id == r_id_);
    } else if (r_fire) {
      memory_r_done();
    }
    match_writes();
    check_status();
    check_readable();
  }

  // ---------------------------------------------------------------------------
  // Write requesters

  uint32_t next_tag(Writer &writer, int w) {
    switch (w) {
      case 0:
        writer.tag_toggle = !writer.tag_toggle;
        return writer.tag_toggle ? 1 : 0;
      case 1:
        writer.tag_toggle = !writer.tag_toggle;
        return writer.tag_toggle ? 3 : 2;
      case 2:
        writer.next_group = (writer.next_group + 1) % 32;
        return 5 + writer.next_group;
      default:
        return 4;
    }
  }

  void generate(Writer &writer, int w) {
    // A cut phase looks far ahead, so that a writer can fill the port's buffer while the memory is held
    size_t lookahead = phase_.cut ? 24 : phase_.gap == 0 ? 6 : 3;
    while (!writer.draining && writer.gen.size() < lookahead) {
      WriteBurst burst;
      uint64_t beat_index = random_.below(8192);
      burst.address = writer.base + beat_index * kBeatBytes;
      uint32_t span = phase_.max_beats[w] - phase_.min_beats[w] + 1;
      uint32_t beats = phase_.min_beats[w] + uint32_t(random_.below(span));
      uint32_t room = uint32_t(kPageBeats - (beat_index % kPageBeats));
      burst.beats = std::min(beats, room);
      burst.seq = writer.next_seq++;
      writer.gen.push_back(burst);
    }
  }

  WriteBurst *find_gen(Writer &writer, uint64_t seq) {
    for (WriteBurst &burst : writer.gen) {
      if (burst.seq == seq) return &burst;
    }
    return nullptr;
  }

  void drive_writer(int w) {
    Writer &writer = writers_[w];
    generate(writer, w);
    uint32_t unsent = 0;
    for (const WriteBurst &burst : writer.gen) unsent += !burst.cmd_sent;

    // Open, fill and close tags in turn
    // A tag is opened only once its count has been zero for longer than the readable lag, as the
    // frame sequencer does when it reuses a region that it has seen readable.
    bool opened = false;
    if (writer.segment == Segment::kOpening) {
      if (writer.draining && unsent == 0) {
        writer.segment = Segment::kDone;
      } else {
        if (!writer.tag_chosen) {
          writer.segment_tag = next_tag(writer, w);
          writer.tag_chosen = true;
        }
        if (top_->abort_active) {
          // Finish started bursts under the last tag, since no tag is opened during an abort
          writer.segment = Segment::kSending;
          writer.segment_left = unsent;
          opened = true;
        } else if (zero_since_[writer.segment_tag] > kReadableLag) {
          top_->tag_open |= uint64_t{1} << writer.segment_tag;
          writer.tag_chosen = false;
          writer.segment = Segment::kSending;
          uint32_t span = phase_.segment_max - phase_.segment_min + 1;
          writer.segment_left = phase_.segment_min + uint32_t(random_.below(span));
          writer.segments++;
          opened = true;
        }
      }
    }
    if (writer.segment == Segment::kSending && writer.draining) writer.segment_left = unsent;
    // Close an empty segment one cycle after its open at the earliest
    if (writer.segment == Segment::kSending && writer.segment_left == 0 && !writer.cmd_on && !opened) {
      writer.segment = Segment::kClosing;
      writer.close_delay = uint32_t(random_.below(4));
    }
    if (writer.segment == Segment::kClosing) {
      if (writer.close_delay == 0) {
        top_->tag_close_valid |= 1u << w;
        put_scalar(top_->tag_close_tag, 6 * w, 6, writer.segment_tag);
        writer.segment = Segment::kOpening;
      } else {
        writer.close_delay--;
      }
    }

    // Offer the next command
    if (!writer.cmd_on && writer.segment == Segment::kSending && writer.segment_left > 0 &&
        writer.hold != Hold::kCommands && (offer_now_ || writer.fence || !random_.chance(phase_.gap))) {
      for (WriteBurst &burst : writer.gen) {
        if (!burst.cmd_sent) {
          burst.tag = writer.segment_tag;
          writer.cmd_on = true;
          writer.cmd_seq = burst.seq;
          break;
        }
      }
    }
    if (writer.cmd_on) {
      const WriteBurst *burst = find_gen(writer, writer.cmd_seq);
      top_->wr_cmd_valid |= 1u << w;
      put_wide(top_->wr_cmd_address, 40 * w, 40, burst->address);
      put_scalar(top_->wr_cmd_beats_minus_one, 8 * w, 8, burst->beats - 1);
      put_scalar(top_->wr_cmd_tag, 6 * w, 6, burst->tag);
    } else {
      top_->wr_cmd_valid &= ~(1u << w);
    }

    // Offer the next data beat, which may run ahead of its command
    if (!writer.beat_on && writer.hold != Hold::kBeats && (offer_now_ || writer.fence || !random_.chance(phase_.gap))) {
      for (WriteBurst &burst : writer.gen) {
        if (burst.beats_sent < burst.beats) {
          writer.beat_on = writer.hold != Hold::kHalf || 2 * burst.beats_sent < burst.beats;
          writer.beat_seq = burst.seq;
          break;
        }
      }
    }
    if (writer.beat_on) {
      const WriteBurst *burst = find_gen(writer, writer.beat_seq);
      Beat data = burst->zero ? Beat{} : write_pattern(w, burst->seq, burst->beats_sent);
      for (int word = 0; word < kWords; word++) top_->wr_beat_data[w * kWords + word] = data[word];
      top_->wr_beat_valid |= 1u << w;
      put_scalar(top_->wr_beat_last, w, 1, burst->beats_sent + 1 == burst->beats);
    } else {
      top_->wr_beat_valid &= ~(1u << w);
    }
  }

  void retire_gen(Writer &writer) {
    while (!writer.gen.empty() && writer.gen.front().cmd_sent &&
           writer.gen.front().beats_sent == writer.gen.front().beats) {
      writer.gen.pop_front();
    }
  }

  void accept_cmd(int w) {
    Writer &writer = writers_[w];
    WriteBurst *burst = find_gen(writer, writer.cmd_seq);
    burst->cmd_sent = true;
    burst->cmd_cycle = cycle_;
    writer.cmd_on = false;
    writer.segment_left--;
    tags_.command(int(burst->tag));
    writer.issued.push_back(*burst);
    for (uint32_t beat = 0; beat < burst->beats; beat++) {
      image_[burst->address + beat * kBeatBytes] = write_pattern(w, burst->seq, beat);
    }
    retire_gen(writer);
  }

  void accept_beat(int w) {
    Writer &writer = writers_[w];
    WriteBurst *burst = find_gen(writer, writer.beat_seq);
    burst->beats_sent++;
    if (burst->beats_sent == burst->beats) writer.data_cycle[burst->seq] = cycle_;
    writer.beat_on = false;
    retire_gen(writer);
  }

  // ---------------------------------------------------------------------------
  // Read requesters

  void drive_reader(int r) {
    Reader &reader = readers_[r];
    if (!reader.cmd_on && !reader.draining && (offer_now_ || !random_.chance(phase_.gap))) {
      uint64_t beat_index = random_.below(16384);
      uint32_t span = phase_.read_max_beats - phase_.read_min_beats + 1;
      uint32_t beats = phase_.read_min_beats + uint32_t(random_.below(span));
      uint32_t room = uint32_t(kPageBeats - (beat_index % kPageBeats));
      reader.cmd = ReadBurst();
      reader.cmd.address = reader.base + beat_index * kBeatBytes;
      reader.cmd.beats = std::min(beats, room);
      reader.cmd_on = true;
    }
    if (reader.cmd_on) {
      top_->rd_cmd_valid |= 1u << r;
      put_wide(top_->rd_cmd_address, 40 * r, 40, reader.cmd.address);
      put_scalar(top_->rd_cmd_beats_minus_one, 8 * r, 8, reader.cmd.beats - 1);
    } else {
      top_->rd_cmd_valid &= ~(1u << r);
    }
    put_scalar(top_->rd_beat_ready, r, 1, !stall_readers_ && random_.chance(phase_.rd_ready));
  }

  void accept_read_cmd(int r) {
    Reader &reader = readers_[r];
    reader.issued.push_back(reader.cmd);
    reader.cmd_on = false;
  }

  void take_read_beat(int r) {
    Reader &reader = readers_[r];
    if (!checker_.check(!reader.issued.empty() && reader.issued.front().ar_seen,
                        "cycle %llu: %s reader got a beat it did not request", (unsigned long long)cycle_,
                        kReaderNames[r])) {
      return;
    }
    ReadBurst &burst = reader.issued.front();
    uint64_t address = burst.address + burst.received * kBeatBytes;
    Beat expected = read_pattern(address);
    bool data_ok = true;
    for (int word = 0; word < kWords; word++) {
      if (uint32_t(top_->rd_beat_data[r * kWords + word]) != expected[word]) data_ok = false;
    }
    checker_.check(data_ok, "cycle %llu: %s read data wrong at 0x%llx", (unsigned long long)cycle_, kReaderNames[r],
                   (unsigned long long)address);
    bool last = (top_->rd_beat_last >> r) & 1;
    bool error = (top_->rd_beat_error >> r) & 1;
    checker_.check(last == (burst.received + 1 == burst.beats), "cycle %llu: %s read last flag wrong at beat %u",
                   (unsigned long long)cycle_, kReaderNames[r], burst.received);
    checker_.check(error == (burst.resp[burst.received] != kOkay), "cycle %llu: %s read error flag wrong at 0x%llx",
                   (unsigned long long)cycle_, kReaderNames[r], (unsigned long long)address);
    burst.received++;
    if (burst.received == burst.beats) {
      reader.issued.pop_front();
      reads_done_++;
    }
  }

  // ---------------------------------------------------------------------------
  // Memory model

  uint64_t due_time() { return cycle_ + phase_.latency + (phase_.jitter ? random_.below(phase_.jitter + 1) : 0); }

  void drive_memory() {
    top_->m_axi_awready = !memory_held_ && random_.chance(phase_.aw_ready);
    top_->m_axi_wready = !memory_held_ && random_.chance(phase_.w_grant);
    top_->m_axi_arready = !memory_held_ && random_.chance(phase_.ar_ready);

    // Offer a write response, possibly out of order across IDs
    // Report responses held before an abort go first once it is raised, one per cycle.
    if (!b_on_ && release_report_b_ && !b_queue_[kIdReport].empty() && b_queue_[kIdReport].front().due <= cycle_) {
      b_on_ = true;
      b_id_ = kIdReport;
    }
    if (!b_on_ && random_.chance(phase_.b_offer)) {
      int pick = pick_due(b_queue_, hold_report_b_ ? int(kIdReport) : -1);
      if (pick >= 0) {
        b_on_ = true;
        b_id_ = uint32_t(pick);
      }
    }
    const bool stray_now = measuring_ && phase_.stray > 0;
    if (!b_on_ && stray_now && random_.chance(phase_.stray)) offer_stray_b();
    top_->m_axi_bvalid = b_on_;
    if (b_on_) {
      top_->m_axi_bid = b_id_;
      top_->m_axi_bresp = b_stray_ ? stray_b_resp_ : b_queue_[b_id_].front().resp;
    }

    // Offer a read beat, interleaving IDs beat by beat
    if (!r_on_ && random_.chance(phase_.r_grant)) {
      int pick = pick_due(r_queue_);
      if (pick >= 0) {
        r_on_ = true;
        r_id_ = uint32_t(pick);
      }
    }
    if (!r_on_ && stray_now && random_.chance(phase_.stray)) offer_stray_r();
    top_->m_axi_rvalid = r_on_;
    if (r_on_ && r_stray_) {
      for (int word = 0; word < kWords; word++) top_->m_axi_rdata[word] = stray_r_beat_[word];
      top_->m_axi_rid = r_id_;
      top_->m_axi_rresp = stray_r_resp_;
      top_->m_axi_rlast = stray_r_last_;
    } else if (r_on_) {
      const RRecord &record = r_queue_[r_id_].front();
      Beat data = read_pattern(record.burst.address + record.sent * kBeatBytes);
      for (int word = 0; word < kWords; word++) top_->m_axi_rdata[word] = data[word];
      top_->m_axi_rid = r_id_;
      top_->m_axi_rresp = record.burst.resp[record.sent];
      top_->m_axi_rlast = record.sent + 1 == record.burst.beats;
    }

    // Hold the address of a stray's ID until the stray is taken
    // A beat still offered after the address handshake would belong to that transaction.
    if (b_on_ && b_stray_ && !top_->m_axi_bready && top_->m_axi_awvalid && top_->m_axi_awid == b_id_) {
      top_->m_axi_awready = 0;
    }
    if (r_on_ && r_stray_ && !top_->m_axi_rready && top_->m_axi_arvalid && top_->m_axi_arid == r_id_) {
      top_->m_axi_arready = 0;
    }
  }

  // Pick an ID with nothing outstanding on the bus, most often the ID of an address still waiting
  template <typename Open>
  int pick_stray(bool waiting, uint32_t waiting_id, Open open) {
    if (waiting && waiting_id < kIds && !open(waiting_id) && random_.chance(0.7)) return int(waiting_id);
    const uint32_t id = uint32_t(random_.below(kIds));
    return open(id) ? -1 : int(id);
  }

  // Answer a write that is not on the bus
  void offer_stray_b() {
    const int id = pick_stray(top_->m_axi_awvalid, top_->m_axi_awid, [&](uint32_t candidate) {
      return aw_open_[candidate] != 0;
    });
    if (id < 0) return;
    b_on_ = true;
    b_stray_ = true;
    b_id_ = uint32_t(id);
    stray_b_resp_ = uint32_t(random_.below(4));
  }

  // Send a read beat that no read on the bus expects
  void offer_stray_r() {
    const int id = pick_stray(top_->m_axi_arvalid, top_->m_axi_arid, [&](uint32_t candidate) {
      return !r_queue_[candidate].empty();
    });
    if (id < 0) return;
    r_on_ = true;
    r_stray_ = true;
    r_id_ = uint32_t(id);
    for (uint32_t &word : stray_r_beat_) word = uint32_t(random_.bits(32));
    stray_r_resp_ = uint32_t(random_.below(4));
    stray_r_last_ = random_.chance(0.8);
  }

  // Count a stray taken by the port, which must drop it
  void take_stray(bool &on, bool &stray, std::array<uint64_t, 2> &count, bool address_waiting) {
    on = false;
    stray = false;
    count[0]++;
    if (address_waiting) count[1]++;
  }

  // Pick an ID whose oldest response is due, at random or oldest first
  template <typename Queues>
  int pick_due(const Queues &queues, int held = -1) {
    std::vector<int> due;
    int oldest = -1;
    uint64_t oldest_order = ~0ull;
    for (int id = 0; id < kIds; id++) {
      if (id != held && !queues[id].empty() && queues[id].front().due <= cycle_) {
        due.push_back(id);
        if (queues[id].front().order < oldest_order) {
          oldest_order = queues[id].front().order;
          oldest = id;
        }
      }
    }
    if (due.empty()) return -1;
    return phase_.reorder ? due[random_.below(due.size())] : oldest;
  }

  int writer_of(uint32_t id) {
    for (int w = 0; w < kWriters; w++) {
      if (kWriterIds[w] == id) return w;
    }
    return -1;
  }

  int reader_of(uint32_t id) {
    for (int r = 0; r < kReaders; r++) {
      if (kReaderIds[r] == id) return r;
    }
    return -1;
  }

  void memory_aw(uint32_t id, uint64_t address, uint32_t len) {
    int w = writer_of(id);
    axi_writes_++;
    if (id < kIds) aw_open_[id]++;
    if (id == 2 || id == 4) axi_post_writes_++;
    if (!checker_.check(w >= 0 && !writers_[w].issued.empty(), "cycle %llu: AW with ID %u matches no write",
                        (unsigned long long)cycle_, id)) {
      return;
    }
    Writer &writer = writers_[w];
    bool ingest_waiting = w >= 2 && ingest_ready();
    WriteBurst burst = writer.issued.front();
    writer.issued.pop_front();
    writer.data_cycle.erase(burst.seq);
    checker_.check(address == burst.address && len + 1 == burst.beats,
                   "cycle %llu: %s AW 0x%llx len %u, expected 0x%llx len %u", (unsigned long long)cycle_,
                   kWriterNames[w], (unsigned long long)address, len, (unsigned long long)burst.address,
                   burst.beats - 1);
    aw_wait_.push_back({w, burst});

    // Count the share at the address, which fixes the data beats that follow in order
    // Counting at the last data beat instead would leave out the bursts still in flight when the
    // window closes, up to two bursts of 64 beats.
    if (measuring_) share_beats_[w] += len + 1;

    // Restart the share windows at a post burst granted while ingest had no whole burst
    if (measuring_ && phase_.window_check) {
      if (w < 2 || ingest_waiting) {
        windows_.add(w < 2, len + 1);
      } else {
        windows_.restart();
      }
    }
  }

  // Ingest has a whole burst in the port that was not granted yet
  // The arbiter sees a burst a cycle after its last command or beat handshake, and the address
  // leaves a cycle after the grant when AWREADY is always high. A burst counts here only when it
  // was whole four cycles before the address, so that a burst that became whole just after the
  // grant is never taken for a waiting one. Windows may therefore end early, never late.
  bool ingest_ready() const {
    for (int w = 0; w < 2; w++) {
      const Writer &writer = writers_[w];
      if (writer.issued.empty()) continue;
      const WriteBurst &head = writer.issued.front();
      auto found = writer.data_cycle.find(head.seq);
      if (found == writer.data_cycle.end()) continue;
      if (std::max(head.cmd_cycle, found->second) + kReadyMargin <= cycle_) return true;
    }
    return false;
  }

  void memory_w(const Beat &data, bool last) {
    if (!w_group_open_) {
      w_groups_.emplace_back();
      w_group_open_ = true;
    }
    w_groups_.back().push_back(data);
    if (last) w_group_open_ = false;
  }

  // Pair data bursts with addresses in order and apply them
  void match_writes() {
    while (!aw_wait_.empty() && !w_groups_.empty() && (w_groups_.size() > 1 || !w_group_open_)) {
      AwRecord record = aw_wait_.front();
      aw_wait_.pop_front();
      std::vector<Beat> beats = w_groups_.front();
      w_groups_.pop_front();
      const WriteBurst &burst = record.burst;
      checker_.check(beats.size() == burst.beats, "cycle %llu: %s burst of %u beats sent %zu data beats",
                     (unsigned long long)cycle_, kWriterNames[record.writer], burst.beats, beats.size());
      uint32_t wrong = 0;
      for (uint32_t beat = 0; beat < beats.size() && beat < burst.beats; beat++) {
        if (beats[beat] != write_pattern(record.writer, burst.seq, beat)) wrong++;
        memory_[burst.address + beat * kBeatBytes] = beats[beat];
      }
      checker_.check(wrong == 0, "cycle %llu: %s burst at 0x%llx has %u wrong beats", (unsigned long long)cycle_,
                     kWriterNames[record.writer], (unsigned long long)burst.address, wrong);

      // Schedule the response after the later of address and last beat
      uint32_t id = kWriterIds[record.writer];
      BRecord response;
      response.due = std::max(due_time(), last_b_due_[id]);
      last_b_due_[id] = response.due;
      response.resp = kOkay;
      if (random_.chance(phase_.write_error)) response.resp = random_.chance(0.5) ? kSlvErr : kDecErr;
      response.order = order_++;
      b_queue_[id].push_back(response);
      writers_[record.writer].awaiting_b.push_back(burst);
    }
  }

  // Sort a report response by the port's abort flop in the cycle it is taken, one cycle behind the input
  void memory_b_done(bool port_abort) {
    uint32_t id = b_id_;
    BRecord response = b_queue_[id].front();
    b_queue_[id].pop_front();
    b_on_ = false;
    axi_writes_--;
    aw_open_[id]--;
    if (id == 2 || id == 4) axi_post_writes_--;
    int w = writer_of(id);
    WriteBurst burst = writers_[w].awaiting_b.front();
    writers_[w].awaiting_b.pop_front();
    tags_.response(int(burst.tag));
    if (burst.tag == kTagReport) {
      report_early_ = !port_abort;
      report_known_ = true;
      if (abort_raised_ != ~0ull && cycle_ - 1 == abort_raised_) report_edge_[0]++;
      if (abort_raised_ != ~0ull && cycle_ - 1 == abort_raised_ + 1) report_edge_[1]++;
    }
    if (response.resp != kOkay) write_errors_[id].push_back(burst.tag);
    writes_done_++;
  }

  void memory_ar(uint32_t id, uint64_t address, uint32_t len) {
    int r = reader_of(id);
    axi_reads_++;
    ReadBurst *burst = nullptr;
    if (r >= 0) {
      for (ReadBurst &candidate : readers_[r].issued) {
        if (!candidate.ar_seen) {
          burst = &candidate;
          break;
        }
      }
    }
    if (!checker_.check(burst != nullptr, "cycle %llu: AR with ID %u matches no read", (unsigned long long)cycle_,
                        id)) {
      return;
    }
    checker_.check(address == burst->address && len + 1 == burst->beats,
                   "cycle %llu: %s AR 0x%llx len %u, expected 0x%llx len %u", (unsigned long long)cycle_,
                   kReaderNames[r], (unsigned long long)address, len, (unsigned long long)burst->address,
                   burst->beats - 1);
    burst->ar_seen = true;
    if (measuring_) read_share_beats_[r] += burst->beats;
    burst->resp.assign(burst->beats, kOkay);
    for (uint32_t &resp : burst->resp) {
      if (random_.chance(phase_.read_error)) resp = random_.chance(0.5) ? kSlvErr : kDecErr;
    }
    RRecord record;
    record.burst = *burst;
    record.sent = 0;
    record.due = std::max(due_time(), last_r_due_[id]);
    last_r_due_[id] = record.due;
    record.order = order_++;
    r_queue_[id].push_back(record);
  }

  void memory_r_done() {
    uint32_t id = r_id_;
    RRecord &record = r_queue_[id].front();
    record.sent++;
    r_on_ = false;
    if (record.sent == record.burst.beats) {
      // One error report per burst that carried an error on any beat
      if (std::any_of(record.burst.resp.begin(), record.burst.resp.end(), [](uint32_t resp) { return resp != kOkay; })) {
        read_errors_[id]++;
      }
      r_queue_[id].pop_front();
      axi_reads_--;
    }
  }

  // ---------------------------------------------------------------------------
  // Checks every cycle

  void check_error_pulses() {
    if (top_->write_error_valid) {
      uint32_t id = top_->write_error_id;
      bool expected = id < kIds && !write_errors_[id].empty();
      if (checker_.check(expected, "cycle %llu: write error pulse for ID %u without an error response",
                         (unsigned long long)cycle_, id)) {
        checker_.check(write_errors_[id].front() == top_->write_error_tag,
                       "cycle %llu: write error of ID %u names tag %u, expected %u", (unsigned long long)cycle_, id,
                       top_->write_error_tag, write_errors_[id].front());
        write_errors_[id].pop_front();
      }
    }
    if (top_->read_error_valid) {
      uint32_t id = top_->read_error_id;
      if (checker_.check(id < kIds && read_errors_[id] > 0,
                         "cycle %llu: read error pulse for ID %u without an error beat", (unsigned long long)cycle_,
                         id)) {
        read_errors_[id]--;
      }
    }
  }

  void check_status() {
    max_writes_ = std::max(max_writes_, axi_writes_);
    max_reads_ = std::max(max_reads_, axi_reads_);
    max_post_writes_ = std::max(max_post_writes_, axi_post_writes_);
    uint32_t slots = std::min<uint32_t>(phase_.ingest_slots, kWriteSlots - 1);
    checker_.check(axi_writes_ <= kWriteSlots && axi_reads_ <= kReadSlots,
                   "cycle %llu: %u writes and %u reads outstanding", (unsigned long long)cycle_, axi_writes_,
                   axi_reads_);
    checker_.check(axi_post_writes_ <= kWriteSlots - slots, "cycle %llu: post class holds %u writes, limit %u",
                   (unsigned long long)cycle_, axi_post_writes_, kWriteSlots - slots);
    uint32_t writes = top_->writes_outstanding;
    uint32_t reads = top_->reads_outstanding;
    checker_.check(writes >= axi_writes_ && writes <= axi_writes_ + 3,
                   "cycle %llu: write count %u against %u on the bus", (unsigned long long)cycle_, writes,
                   axi_writes_);
    checker_.check(reads >= axi_reads_ && reads <= axi_reads_ + 4, "cycle %llu: read count %u against %u on the bus",
                   (unsigned long long)cycle_, reads, axi_reads_);
    if (axi_writes_ != 0 || axi_reads_ != 0) {
      checker_.check(!top_->idle, "cycle %llu: idle with transactions outstanding", (unsigned long long)cycle_);
    }
  }

  // A tag reads as readable only when the model allows it, and soon after it does
  void check_readable() {
    uint64_t readable = top_->tag_readable;

    // The report tag is answered when its last response came before the abort
    // A drop inside the abort clears the mark without a response and leaves the model's count up,
    // so the model's readable bit guards the check, and after an abort only a later response makes
    // the mark known again.
    const bool report_readable = (readable >> kTagReport) & 1;
    if (top_->report_answered) {
      checker_.check(report_readable && report_known_ && report_early_,
                     "cycle %llu: report tag answered, readable %d, last response %s", (unsigned long long)cycle_,
                     report_readable ? 1 : 0, !report_known_ ? "unknown" : report_early_ ? "early" : "late");
    } else if (report_readable && report_known_ && report_early_ && tags_.readable(kTagReport)) {
      checker_.check(false, "cycle %llu: report tag readable after a response before the abort, not answered",
                     (unsigned long long)cycle_);
    }
    for (int tag = 0; tag < kTags; tag++) {
      bool dut = (readable >> tag) & 1;
      bool model = tags_.readable(tag);
      if (model) {
        readable_since_[tag]++;
      } else {
        readable_since_[tag] = 0;
      }
      if (tags_.count(tag) == 0) {
        zero_since_[tag]++;
      } else {
        zero_since_[tag] = 0;
      }
      // Drops during an abort are not seen on the bus, so the model cannot follow the count then
      if (top_->abort_active || port_abort_) continue;
      if (dut) {
        checker_.check(model, "cycle %llu: tag %d readable with %u writes counted, closed %d",
                       (unsigned long long)cycle_, tag, tags_.count(tag), tags_.closed(tag));
      } else if (readable_since_[tag] > kReadableLag) {
        checker_.check(false, "cycle %llu: tag %d not readable %d cycles after its last response or close",
                       (unsigned long long)cycle_, tag, kReadableLag);
        readable_since_[tag] = 0;
      }
    }
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  uint64_t seed_;
  ref_mem_tags::TagModel tags_;
  Phase phase_{};
  uint64_t cycle_ = 0;
  uint64_t order_ = 0;
  std::array<Writer, kWriters> writers_;
  std::array<Reader, kReaders> readers_;
  std::deque<AwRecord> aw_wait_;
  std::deque<std::vector<Beat>> w_groups_;
  bool w_group_open_ = false;
  std::array<std::deque<BRecord>, kIds> b_queue_;
  std::array<std::deque<RRecord>, kIds> r_queue_;
  bool b_on_ = false;
  uint32_t b_id_ = 0;
  bool r_on_ = false;
  uint32_t r_id_ = 0;
  bool b_stray_ = false;
  bool r_stray_ = false;
  uint32_t stray_b_resp_ = 0;
  Beat stray_r_beat_{};
  uint32_t stray_r_resp_ = 0;
  bool stray_r_last_ = false;
  std::array<uint32_t, kIds> aw_open_{};
  std::array<uint64_t, 2> strays_b_{};  // taken, and taken with an address of the same ID waiting
  std::array<uint64_t, 2> strays_r_{};
  std::array<uint64_t, kIds> last_b_due_{};
  std::array<uint64_t, kIds> last_r_due_{};
  std::array<std::deque<uint32_t>, kIds> write_errors_;
  std::array<uint32_t, kIds> read_errors_{};
  uint32_t axi_writes_ = 0;
  uint32_t axi_reads_ = 0;
  uint32_t axi_post_writes_ = 0;
  uint32_t max_writes_ = 0;
  uint32_t max_reads_ = 0;
  uint32_t max_post_writes_ = 0;
  std::map<uint64_t, Beat> memory_;
  std::map<uint64_t, Beat> image_;
  std::array<uint64_t, kWriters> share_beats_{};
  std::array<uint64_t, kReaders> read_share_beats_{};
  ShareWindows windows_;
  bool measuring_ = false;
  bool offer_now_ = false;
  bool stall_readers_ = false;
  bool hold_report_b_ = false;
  bool release_report_b_ = false;
  bool port_abort_ = false;
  bool report_early_ = false;
  bool report_known_ = false;
  uint64_t abort_raised_ = ~0ull;
  bool memory_held_ = false;
  std::array<uint64_t, kWriters> cuts_{};
  std::array<uint64_t, 4> cut_kinds_{};
  std::array<uint32_t, 2> report_edge_{};
  std::array<uint32_t, kTags> readable_since_{};
  std::array<uint32_t, kTags> zero_since_{};
  uint64_t writes_done_ = 0;
  uint64_t reads_done_ = 0;
};

Phase base_phase(const char *name) {
  Phase phase{};
  phase.name = name;
  phase.cycles = 40000;
  phase.reset_first = false;
  phase.latency = 144;
  phase.jitter = 40;
  phase.aw_ready = 0.7;
  phase.w_grant = 0.6;
  phase.b_offer = 0.7;
  phase.ar_ready = 0.7;
  phase.r_grant = 0.6;
  phase.reorder = true;
  phase.write_error = 0.03;
  phase.read_error = 0.01;
  phase.writer_on = {true, true, true, true};
  phase.min_beats = {1, 1, 1, 1};
  phase.max_beats = {kMaxBurst, kMaxBurst, kMaxBurst, kMaxBurst};
  phase.reader_on = {true, true};
  phase.read_min_beats = 1;
  phase.read_max_beats = kMaxBurst;
  phase.gap = 0.3;
  phase.rd_ready = 0.7;
  phase.segment_min = 0;
  phase.segment_max = 12;
  phase.ingest_weight = 6;
  phase.post_weight = 4;
  phase.doppler_weight = 1;
  phase.angle_weight = 1;
  phase.ingest_slots = 14;
  phase.share_min = 0;
  phase.read_share_min = 0;
  phase.share_max = 0;
  phase.read_share_max = 0;
  phase.window_check = false;
  phase.seed_offset = 0;
  phase.expect_limits = false;
  phase.resets = 0;
  phase.abort = false;
  phase.cut = false;
  phase.cut_rotation = 0;
  phase.stray = 0;
  phase.stray_waiting = false;
  return phase;
}

std::vector<Phase> phases() {
  std::vector<Phase> list;

  // Random traffic on every requester with errors and reordering
  Phase mixed = base_phase("mixed");
  list.push_back(mixed);

  // Cube rows against saturating post traffic at a 25 % grant
  Phase share = base_phase("share_grant25");
  share.cycles = 120000;
  share.reset_first = true;
  share.w_grant = 0.25;
  share.aw_ready = 1.0;
  share.b_offer = 1.0;
  share.gap = 0;
  share.writer_on = {true, false, true, true};
  share.min_beats = {2, 1, 1, 1};
  share.max_beats = {2, kMaxBurst, kMaxBurst, kMaxBurst};
  share.reader_on = {false, false};
  share.segment_min = 100000;
  share.segment_max = 100000;
  share.write_error = 0;
  share.share_min = kIngestShareTarget;
  share.share_max = 6.0 / 10.0 + kShareTolerance;
  share.window_check = true;
  list.push_back(share);

  // Both classes with random bursts at the full grant and short latency
  Phase full = share;
  full.name = "share_full_grant";
  full.cycles = 60000;
  full.w_grant = 1.0;
  full.latency = 16;
  full.jitter = 8;
  full.writer_on = {true, true, true, true};
  list.push_back(full);

  // Ingest bursts of up to 64 beats at the full grant, at several seeds
  // The cube writer's next burst is at times still filling when the data channel frees, and the
  // post burst granted alone then is not charged, so the share is checked over the windows of the
  // interface rule rather than over the phase. The last run keeps the 60 % split with weights of
  // 192 and 128 beats, far above the burst length.
  for (uint64_t offset : {1, 2, 3, 4, 5}) {
    Phase long_ingest = full;
    long_ingest.name = "share_full_long_ingest";
    long_ingest.seed_offset = offset;
    long_ingest.min_beats = {1, 1, 1, 1};
    long_ingest.max_beats = {kMaxBurst, kMaxBurst, kMaxBurst, kMaxBurst};
    long_ingest.share_min = 0;
    long_ingest.share_max = 0;
    if (offset == 5) {
      long_ingest.ingest_weight = 192;
      long_ingest.post_weight = 128;
    }
    list.push_back(long_ingest);
  }

  // Programmed weights and reserved slots
  Phase custom = full;
  custom.name = "share_weights_2_8";
  custom.ingest_weight = 2;
  custom.post_weight = 8;
  custom.ingest_slots = 24;
  custom.latency = 144;
  custom.share_min = 0.2;
  custom.share_max = 0;
  custom.min_beats = {1, 1, 1, 1};
  custom.max_beats = {kMaxBurst, kMaxBurst, kMaxBurst, kMaxBurst};
  list.push_back(custom);

  // Long latency with short bursts fills every slot
  Phase limits = base_phase("limits");
  limits.cycles = 30000;
  limits.latency = 600;
  limits.jitter = 50;
  limits.aw_ready = 1.0;
  limits.w_grant = 1.0;
  limits.ar_ready = 1.0;
  limits.r_grant = 1.0;
  limits.b_offer = 1.0;
  limits.gap = 0;
  limits.rd_ready = 1.0;
  limits.max_beats = {4, 4, 4, 4};
  limits.read_max_beats = 2;
  limits.ingest_slots = 0;
  limits.expect_limits = true;
  list.push_back(limits);

  // Resets in mid-traffic with the memory model reset alongside
  Phase resets = base_phase("reset_traffic");
  resets.cycles = 60000;
  resets.resets = 3;
  list.push_back(resets);

  // Abort in mid-traffic, then clean traffic again
  Phase abort = base_phase("abort");
  abort.cycles = 40000;
  abort.abort = true;
  list.push_back(abort);

  // Aborts that cut every writer mid-burst, each writer holding back something else in turn
  // In the last two every writer runs on with bursts of eight beats until the port's buffer is full, which then
  // ends on a burst boundary, so that the offer of the next burst is taken back by the abort.
  for (uint32_t rotation = 0; rotation < 6; rotation++) {
    Phase cut = base_phase("abort_cut");
    cut.cycles = 16000;
    cut.abort = true;
    cut.cut = true;
    cut.cut_rotation = rotation;
    if (rotation >= 4) {
      cut.min_beats = {8, 8, 8, 8};
      cut.max_beats = {8, 8, 8, 8};
    }
    list.push_back(cut);
  }

  // Heavy backpressure everywhere, in-order responses
  Phase slow = base_phase("backpressure");
  slow.cycles = 40000;
  slow.aw_ready = 0.2;
  slow.w_grant = 0.3;
  slow.ar_ready = 0.2;
  slow.r_grant = 0.3;
  slow.b_offer = 0.3;
  slow.rd_ready = 0.3;
  slow.gap = 0.6;
  slow.reorder = false;
  slow.latency = 60;
  slow.write_error = 0.1;
  slow.read_error = 0.05;
  slow.doppler_weight = 3;
  slow.angle_weight = 1;
  list.push_back(slow);

  // Saturating reads at read weights 3:1
  Phase reads = base_phase("read_share");
  reads.cycles = 60000;
  reads.reset_first = true;
  reads.writer_on = {false, false, false, false};
  reads.ar_ready = 1.0;
  reads.r_grant = 1.0;
  reads.rd_ready = 1.0;
  reads.gap = 0;
  reads.read_error = 0;
  reads.doppler_weight = 3;
  reads.angle_weight = 1;
  reads.read_share_min = 0.75;
  reads.read_share_max = 0.75 + kShareTolerance;
  list.push_back(reads);

  // Responses on IDs with nothing outstanding, often while an address of the same ID waits for its ready
  // The short latency empties each ID between addresses, as a memory that answers at once does.
  Phase stray = base_phase("stray_slow_address");
  stray.cycles = 40000;
  stray.latency = 8;
  stray.jitter = 4;
  stray.aw_ready = 0.1;
  stray.ar_ready = 0.1;
  stray.r_grant = 1.0;
  stray.rd_ready = 1.0;
  stray.read_max_beats = 4;
  stray.stray = 0.05;
  stray.stray_waiting = true;
  list.push_back(stray);

  // The same with the readers slow, so that strays wait in the port behind beats it cannot deliver yet
  Phase stray_stalled = stray;
  stray_stalled.name = "stray_stalled_readers";
  stray_stalled.rd_ready = 0.2;
  list.push_back(stray_stalled);

  Phase stray_mixed = base_phase("stray_mixed");
  stray_mixed.cycles = 40000;
  stray_mixed.stray = 0.02;
  list.push_back(stray_mixed);

  // Zero weights count as one, and INGEST_SLOTS above 31 as 31
  Phase zero = base_phase("zero_weights");
  zero.cycles = 20000;
  zero.ingest_weight = 0;
  zero.post_weight = 0;
  zero.doppler_weight = 0;
  zero.angle_weight = 0;
  zero.ingest_slots = 45;
  list.push_back(zero);

  return list;
}

}  // namespace

// The stimulus seed is fixed, and +seed=N picks another one for exploration
int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 0x6D656D70;
  const char *match = Verilated::commandArgsPlusMatch("seed=");
  if (match[0] != '\0') seed = std::strtoull(match + 6, nullptr, 10);
  std::printf("mem_port: stimulus seed %llu\n", static_cast<unsigned long long>(seed));
  Bench bench(seed);
  return bench.run(phases());
}

// Report writer testbench

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"

namespace {

constexpr uint64_t kCycleLimit = 20'000'000;
constexpr uint64_t kFrameCycleLimit = 400'000;
constexpr uint32_t kMagic = 0x48524448;
constexpr uint8_t kFill = 0xA5;
constexpr uint32_t kTagReport = 4;
constexpr int kFragWords = 128;
// Header word 11 repeats this statistics word, the map clamp count
constexpr int kStatMapClamp = 60;
constexpr uint64_t kNever = ~uint64_t{0};
// Cycles from the abort input, which the writer registers, or from the last write beat it still
// owed, until busy falls
constexpr uint64_t kAbortIdleCycles = 3;

// One frame of the report writer
struct Case {
  std::string label;
  uint64_t list_address = 0;      // byte address, 32-byte aligned
  uint32_t capacity = 1;
  uint32_t tx_count = 1;
  uint32_t log2_doppler = 4;
  uint32_t frame_number = 0;
  uint32_t desc_tag = 0;
  uint32_t detections = 0;        // detections that reach the angle engine
  double second_peak_rate = 0.0;  // chance of a second record per detection
  uint32_t cfar_extra = 0;        // detections not forwarded by CFAR
  double record_rate = 1.0;       // chance of offering a record in a cycle
  double cmd_ready_rate = 1.0;
  double beat_ready_rate = 1.0;
  int end_delay = 1;              // cycles from the last record to the end pulse, 0 for the same
  int others_delay = 0;           // cycles after the end pulse before the other writes are done
  int response_latency = 20;
  int readable_delay = 3;         // cycles from a write response to the tag's readable bit
  uint64_t reset_after = 0;       // drop reset at this cycle of the frame, 0 for none
  uint64_t abort_after = 0;       // raise the abort at this cycle of the frame, 0 for none
  bool abort_near_header = false;  // raise the abort relative to the header's response instead
  int header_offset = 0;           // cycles from the header's write response to the abort
  int count_delay = 1;             // cycles from a taken command to its count on the readable bit
  // Answer the header this many cycles after its count, before its beats are taken, which no memory
  // port does (-1 for never). The writer cannot see that count, and the bound checker must report
  // it, with a_header_counted_first after a gap of one cycle and a_header_count_shown after none.
  int header_unseen_gap = -1;
};

struct Burst {
  uint64_t address = 0;
  uint32_t beats = 0;
  bool header = false;
};

// A write response on its way to the tag's readable bit
struct Retired {
  uint64_t due = 0;
  bool header = false;
  bool early = false;  // taken no later than the cycle of the abort input
};

class Bench {
 public:
  Bench(hr_unit::Checker &checker, hr_unit::Random &random) : checker_(checker), random_(random) {
    top_.clk = 0;
    clear_inputs();
    reset_pulse();
    for (int i = 0; i < 4; ++i) tick();
  }

  ~Bench() { top_.final(); }

  void run(const Case &test) {
    const uint32_t length = 1u << test.log2_doppler;
    const uint32_t chirps = test.tx_count * length;
    const uint32_t pairs = (test.capacity + 1) / 2;
    const uint64_t stats = test.list_address + 64 + 32ull * pairs;
    const uint32_t frag_beats = (chirps + 63) / 64;
    const uint64_t region_end = stats + 256 + 32ull * frag_beats;

    // Records of the frame, first peak before second
    std::vector<hr::Record> records;
    for (uint32_t d = 0; d < test.detections; ++d) {
      hr::Record first;
      first.range_bin = static_cast<uint16_t>(random_.below(512));
      first.doppler_bin = static_cast<uint16_t>(random_.below(256));
      first.azimuth = static_cast<int16_t>(random_.bits(16));
      first.elevation = static_cast<int16_t>(random_.bits(16));
      first.snr = static_cast<uint16_t>(random_.bits(16));
      first.magnitude = static_cast<uint32_t>(random_.bits(32));
      const bool second = random_.chance(test.second_peak_rate);
      first.flags = second ? 2 : 0;
      records.push_back(first);
      if (second) {
        hr::Record next = first;
        next.azimuth = static_cast<int16_t>(random_.bits(16));
        next.magnitude = static_cast<uint32_t>(random_.bits(32));
        next.flags = 3;
        records.push_back(next);
      }
    }
    const uint32_t written = std::min<uint32_t>(records.size(), test.capacity);
    const uint32_t dropped = static_cast<uint32_t>(records.size()) - written;

    // Header inputs and the fragment map
    const uint32_t cfar_detections = test.detections + test.cfar_extra;
    const uint32_t status = static_cast<uint32_t>(random_.bits(4));
    const uint32_t missing = static_cast<uint32_t>(random_.bits(12));
    const uint32_t ingest_sat = static_cast<uint32_t>(random_.bits(32));
    const uint32_t post_sat = static_cast<uint32_t>(random_.bits(32));
    for (int w = 0; w < kFragWords; ++w) frag_[w] = static_cast<uint32_t>(random_.bits(32));
    std::array<uint32_t, 64> stats_in{};
    for (uint32_t &word : stats_in) word = static_cast<uint32_t>(random_.bits(32));

    memory_.clear();
    bursts_.clear();
    pending_beats_.clear();
    responses_.clear();
    retired_.clear();
    aw_queue_.clear();
    tag_count_ = 0;
    count_due_.clear();
    counted_ = 0;
    answered_total_ = 0;
    early_answers_ = 0;
    early_due_ = kNever;
    unseen_answer_ = kNever;
    burst_count_ = 0;
    pending_cmds_ = 0;
    tag_closed_ = false;
    readable_ = false;
    answered_ = false;
    last_early_ = false;
    header_due_ = kNever;
    header_readable_ = kNever;
    abort_cycle_ = kNever;
    readable_delay_ = static_cast<uint64_t>(test.readable_delay);

    top_.cfg_list_address = test.list_address >> 5;
    top_.cfg_capacity = test.capacity;
    top_.cfg_tx_count = test.tx_count;
    top_.cfg_log2_doppler = test.log2_doppler;
    top_.cfg_frame_number = test.frame_number;
    top_.cfg_desc_tag = test.desc_tag;
    top_.cfar_detections = cfar_detections;
    top_.cfar_not_forwarded = test.cfar_extra;
    top_.frame_status = status;
    top_.missing_fragments = missing;
    top_.ingest_saturation = ingest_sat;
    top_.post_saturation = post_sat;
    for (int w = 0; w < 64; ++w) top_.stats_block[w] = stats_in[w];
    top_.other_writes_done = 0;
    top_.start = 1;
    tick();
    top_.start = 0;
    const uint64_t start_cycle = cycle_;

    const uint64_t assertion_errors = Verilated::threadContextp()->errorCount();
    size_t sent = 0;
    uint64_t end_cycle = 0;
    bool end_sent = false;
    bool others_done = false;
    bool closed_seen = false;
    bool header_started = false;
    bool done = false;
    uint64_t header_response_cycle = 0;
    int header_responses = 0;
    int header_bursts = 0;
    int done_pulses = 0;
    int abort_done_pulses = 0;
    bool aborting = false;
    uint64_t abort_cycle = 0;
    uint64_t settled = kNever;
    uint64_t idle = kNever;
    while (!done) {
      const uint64_t now = cycle_ - start_cycle;
      if (now > kFrameCycleLimit) {
        checker_.check(false, "%s: no frame-done pulse within %llu cycles", test.label.c_str(),
                       static_cast<unsigned long long>(kFrameCycleLimit));
        return;
      }
      if (test.reset_after != 0 && now == test.reset_after) {
        checker_.progress("%s: reset after %llu cycles, %zu records sent", test.label.c_str(),
                          static_cast<unsigned long long>(now), sent);
        reset_pulse();
        return;
      }
      const bool near_header = test.abort_near_header && !aborting && header_due_ != kNever &&
                               static_cast<int64_t>(cycle_) == static_cast<int64_t>(header_due_) + test.header_offset;
      if ((test.abort_after != 0 && now == test.abort_after) || near_header) {
        checker_.progress("%s: abort after %llu cycles, %zu records sent, %zu commands and %zu beats "
                          "accepted but unmatched, %zu responses due",
                          test.label.c_str(), static_cast<unsigned long long>(now), sent, bursts_.size(),
                          pending_beats_.size(), aw_queue_.size() + responses_.size());
        aborts_with_writes_ +=
            bursts_.size() + aw_queue_.size() + responses_.size() + retired_.size() == 0 ? 0 : 1;
        top_.abort_active = 1;
        aborting = true;
        abort_cycle = cycle_;
        abort_cycle_ = cycle_;
      }
      if (aborting) {
        if (settled == kNever && bursts_.empty() && pending_beats_.empty()) settled = cycle_;
        if (idle == kNever && !top_.busy) idle = cycle_;
        if (idle != kNever && settled != kNever && bursts_.empty() && all_responded()) {
          // Expect the frame done when the header's response came back no later than the cycle of
          // the abort input, whatever its delay to the readable bit
          const bool answered = header_due_ != kNever && header_due_ <= abort_cycle;
          top_.eval();
          if (top_.frame_done) abort_done_pulses++;
          checker_.check(abort_done_pulses == (answered ? 1 : 0),
                         "%s: %d frame-done pulses in the abort, header answered %s", test.label.c_str(),
                         abort_done_pulses, answered ? "before it" : "after it or never");
          if (test.abort_near_header) {
            checker_.progress("%s: abort %d cycles after the header's response, readable %d cycles after it, "
                              "frame %s",
                              test.label.c_str(), test.header_offset, test.readable_delay,
                              abort_done_pulses != 0 ? "done" : "dropped");
          }
          const uint64_t header_wait = header_started && header_readable_ != kNever ? header_readable_ + 2 : 0;
          finish_abort(test, abort_cycle, settled, idle, header_wait);
          if (answered) {
            checker_.check(top_.records_written == written && top_.records_dropped == dropped,
                           "%s: counts after the abort written %u dropped %u, expected %u and %u",
                           test.label.c_str(), top_.records_written, top_.records_dropped, written, dropped);
            compare_list(test, records, written, dropped, cfar_detections, status, missing, ingest_sat, post_sat,
                         stats_in, chirps, pairs, frag_beats);
          }
          return;
        }
        if (cycle_ - abort_cycle > 100000) {
          checker_.check(false, "%s: abort never settled", test.label.c_str());
          return;
        }
      }

      // Offer records, then the end pulse
      top_.detections_end = 0;
      if (aborting) {
        top_.record_valid = 0;
      } else if (sent < records.size()) {
        if (!top_.record_valid && random_.chance(test.record_rate)) {
          top_.record_valid = 1;
          pack_bits(records[sent]);
        }
      } else if (!end_sent && (test.end_delay == 0 || cycle_ >= end_cycle)) {
        top_.detections_end = 1;
        end_sent = true;
        end_cycle = cycle_;
      }
      const uint64_t others_cycle = end_cycle + static_cast<uint64_t>(test.others_delay);
      if (end_sent && !others_done && cycle_ >= others_cycle) {
        others_done = true;
      }
      top_.other_writes_done = others_done ? 1 : 0;

      // Memory side
      top_.wr_cmd_ready = random_.chance(test.cmd_ready_rate) ? 1 : 0;
      top_.wr_beat_ready = random_.chance(test.beat_ready_rate) ? 1 : 0;
      const bool hold_header = test.header_unseen_gap >= 0 && tag_closed_ && early_answers_ == 0;
      if (hold_header) top_.wr_beat_ready = 0;
      top_.report_tag_readable = readable_ ? 1 : 0;
      top_.report_tag_answered = answered_ ? 1 : 0;
      top_.clk = 0;
      top_.eval();
      if (aborting) {
        checker_.check((!top_.wr_cmd_valid || beats_ahead()) && !top_.tag_close_valid,
                       "%s: command other than that of a begun burst or tag close during the abort",
                       test.label.c_str());
        checker_.check(!top_.frame_done || (header_due_ != kNever && header_due_ <= abort_cycle),
                       "%s: frame done %llu cycles into the abort for a header answered after it",
                       test.label.c_str(), static_cast<unsigned long long>(cycle_ - abort_cycle));
        if (top_.frame_done) {
          checker_.check(top_.records_written == written && top_.records_dropped == dropped,
                         "%s: counts at the frame done in the abort written %u dropped %u, expected %u and %u",
                         test.label.c_str(), top_.records_written, top_.records_dropped, written, dropped);
        }
      }

      // Answer a fragment-map read one cycle later
      const bool frag_read = top_.frag_read_enable;
      const uint32_t frag_address = top_.frag_read_address;

      const bool record_fire = top_.record_valid && top_.record_ready;
      if (record_fire) {
        sent++;
        if (sent == records.size()) {
          end_cycle = cycle_ + static_cast<uint64_t>(std::max(test.end_delay, 1));
          if (test.end_delay == 0) {
            top_.detections_end = 1;
            end_sent = true;
            end_cycle = cycle_;
          }
        }
      }
      if (top_.tag_close_valid) {
        checker_.check(!closed_seen && top_.tag_close_tag == kTagReport,
                       "%s: tag close %u repeated or wrong", test.label.c_str(),
                       top_.tag_close_tag);
        checker_.check(pending_beats_.empty() && pending_cmds_ == 0,
                       "%s: tag closed with a burst still open", test.label.c_str());
        closed_seen = true;
        tag_closed_ = true;
      }
      if (top_.wr_cmd_valid && top_.wr_cmd_ready) {
        Burst burst;
        burst.address = top_.wr_cmd_address;
        burst.beats = top_.wr_cmd_beats_minus_one + 1;
        burst.header = burst.address < test.list_address + 64;
        checker_.check(top_.wr_cmd_tag == kTagReport, "%s: write tag %u", test.label.c_str(),
                       top_.wr_cmd_tag);
        checker_.check(burst.address % 32 == 0 && burst.beats <= 64 &&
                           (burst.address % 4096) + 32ull * burst.beats <= 4096,
                       "%s: burst at 0x%llx of %u beats breaks a burst rule", test.label.c_str(),
                       static_cast<unsigned long long>(burst.address), burst.beats);
        checker_.check(burst.address >= test.list_address &&
                           burst.address + 32ull * burst.beats <= region_end,
                       "%s: burst at 0x%llx of %u beats outside the list region",
                       test.label.c_str(),
                       static_cast<unsigned long long>(burst.address), burst.beats);
        if (burst.header) {
          checker_.check(closed_seen && others_done && body_responded(),
                         "%s: header written before the other writes completed",
                         test.label.c_str());
          header_started = true;
          header_bursts++;
        } else {
          checker_.check(!header_started, "%s: write after the header", test.label.c_str());
        }
        bursts_.push_back(burst);
        count_due_.push_back({cycle_ + static_cast<uint64_t>(test.count_delay), burst.header});
        pending_cmds_++;
        burst_count_++;
      }
      if (top_.wr_beat_valid && top_.wr_beat_ready) {
        std::vector<uint8_t> beat(32);
        for (int i = 0; i < 8; ++i) {
          const uint32_t word = top_.wr_beat_data[i];
          for (int b = 0; b < 4; ++b) beat[4 * i + b] = static_cast<uint8_t>(word >> (8 * b));
        }
        pending_beats_.push_back({beat, top_.wr_beat_last != 0});
      }
      if (top_.frame_done) {
        checker_.check(header_responses == header_bursts && header_bursts > 0 &&
                           cycle_ > header_response_cycle,
                       "%s: frame done before the header response", test.label.c_str());
        if (aborting) {
          abort_done_pulses++;
        } else {
          done_pulses++;
          done = true;
        }
      }
      top_.clk = 1;
      top_.eval();
      if (test.header_unseen_gap >= 0) {
        const uint64_t reported = Verilated::threadContextp()->errorCount() - assertion_errors;
        if (reported != 0 || (unseen_answer_ != kNever && cycle_ > unseen_answer_ + 16)) {
          checker_.check(reported == 1 && cycle_ == unseen_answer_,
                         "%s: %llu assertion reports, the header answered unseen at cycle %llu, this is cycle %llu",
                         test.label.c_str(), static_cast<unsigned long long>(reported),
                         static_cast<unsigned long long>(unseen_answer_), static_cast<unsigned long long>(cycle_));
          checker_.check(!top_.frame_done && top_.busy, "%s: writer left its wait", test.label.c_str());
          checker_.progress("%s: header counted and answered while the writer held its beats, %llu report "
                            "by the bound checker %lld cycles after the answer",
                            test.label.c_str(), static_cast<unsigned long long>(reported),
                            static_cast<long long>(cycle_) - static_cast<long long>(unseen_answer_));
          reset_pulse();
          return;
        }
      }
      top_.frag_read_data = frag_read ? frag_[frag_address % kFragWords] : 0xDEADBEEF;
      if (record_fire) top_.record_valid = 0;
      checker_.count_cycle();
      cycle_++;

      // Pair beats with commands, land them, then count the write at AW and answer it
      while (!bursts_.empty() && pending_beats_.size() >= bursts_.front().beats) {
        const Burst burst = bursts_.front();
        bursts_.pop_front();
        pending_cmds_--;
        for (uint32_t i = 0; i < burst.beats; ++i) {
          const auto &beat = pending_beats_.front();
          checker_.check(beat.second == (i + 1 == burst.beats),
                         "%s: last flag wrong on beat %u of the burst at 0x%llx",
                         test.label.c_str(), i, static_cast<unsigned long long>(burst.address));
          for (int b = 0; b < 32; ++b) {
            const uint64_t address = burst.address + 32ull * i + b;
            checker_.check(memory_.count(address) == 0, "%s: byte 0x%llx written twice",
                           test.label.c_str(), static_cast<unsigned long long>(address));
            memory_[address] = beat.first[b];
          }
          pending_beats_.pop_front();
        }
        aw_queue_.push_back({cycle_ + 2 + random_.below(4), burst.header});
      }
      while (!aw_queue_.empty() && cycle_ >= aw_queue_.front().first) {
        tag_count_++;
        responses_.push_back({cycle_ + test.response_latency + random_.below(8),
                              aw_queue_.front().second});
        if (aw_queue_.front().second) header_due_ = responses_.back().first;
        aw_queue_.pop_front();
      }
      // Sort each response by the abort input in its cycle, then count it after the readable delay
      while (!responses_.empty() && cycle_ >= responses_.front().first) {
        Retired retired;
        retired.due = responses_.front().first + readable_delay_;
        retired.header = responses_.front().second;
        retired.early = abort_cycle_ == kNever || responses_.front().first <= abort_cycle_;
        retired_.push_back(retired);
        responses_.pop_front();
      }
      while (!retired_.empty() && cycle_ >= retired_.front().due) {
        tag_count_--;
        if (retired_.front().header && early_answers_ != 0) {
          early_answers_--;
        } else {
          answered_total_++;
        }
        last_early_ = retired_.front().early;
        if (retired_.front().header) {
          header_responses++;
          header_response_cycle = cycle_;
          header_readable_ = cycle_;
        }
        retired_.pop_front();
      }
      // Count a burst from its command, as the memory port must for the close to be safe
      while (!count_due_.empty() && cycle_ >= count_due_.front().first) {
        if (test.header_unseen_gap >= 0 && count_due_.front().second) {
          early_due_ = cycle_ + static_cast<uint64_t>(test.header_unseen_gap);
        }
        count_due_.pop_front();
        counted_++;
      }
      if (cycle_ >= early_due_) {
        early_due_ = kNever;
        early_answers_++;
        answered_total_++;
        unseen_answer_ = cycle_;
      }
      readable_ = tag_closed_ && counted_ == answered_total_;
      answered_ = readable_ && last_early_;
    }
    top_.record_valid = 0;
    top_.detections_end = 0;

    // Let the frame settle, then compare the list image
    for (int i = 0; i < 16; ++i) {
      tick();
      checker_.check(!top_.wr_cmd_valid && !top_.wr_beat_valid && !top_.frame_done && !top_.busy,
                     "%s: activity after frame done", test.label.c_str());
    }
    checker_.check(done_pulses == 1, "%s: %d frame-done pulses", test.label.c_str(), done_pulses);
    checker_.check(top_.records_written == written && top_.records_dropped == dropped,
                   "%s: counts written %u dropped %u, expected %u and %u", test.label.c_str(),
                   top_.records_written, top_.records_dropped, written, dropped);

    compare_list(test, records, written, dropped, cfar_detections, status, missing, ingest_sat, post_sat, stats_in,
                 chirps, pairs, frag_beats);
    checker_.progress("%s: %zu records, %u written, %u dropped, %zu bursts, %llu cycles",
                      test.label.c_str(), records.size(), written, dropped, burst_count_,
                      static_cast<unsigned long long>(cycle_ - start_cycle));
  }

 private:
  void clear_inputs() {
    top_.start = 0;
    top_.abort_active = 0;
    top_.record_valid = 0;
    top_.detections_end = 0;
    top_.other_writes_done = 0;
    top_.report_tag_readable = 0;
    top_.wr_cmd_ready = 0;
    top_.wr_beat_ready = 0;
  }

  void tick() {
    top_.clk = 0;
    top_.eval();
    top_.clk = 1;
    top_.eval();
    checker_.count_cycle();
    cycle_++;
  }

  // Drop reset between clock edges, hold it for a few cycles and release it
  void reset_pulse() {
    top_.rst_n = 1;
    top_.eval();
    top_.rst_n = 0;
    clear_inputs();
    top_.eval();
    for (int i = 0; i < 3; ++i) tick();
    top_.clk = 0;
    top_.eval();
    top_.rst_n = 1;
    top_.eval();
    tick();
  }

  void pack_bits(const hr::Record &rec) {
    uint8_t bytes[16];
    hr::pack_record(rec, bytes);
    for (int i = 0; i < 4; ++i) {
      top_.record_bits[i] = static_cast<uint32_t>(bytes[4 * i]) |
                            (static_cast<uint32_t>(bytes[4 * i + 1]) << 8) |
                            (static_cast<uint32_t>(bytes[4 * i + 2]) << 16) |
                            (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
    }
  }

  // Beats taken ahead of their command
  bool beats_ahead() const {
    size_t commanded = 0;
    for (const Burst &burst : bursts_) commanded += burst.beats;
    return pending_beats_.size() > commanded;
  }

  // Compare the list image with the layout: header, records, statistics block and fragment map
  void compare_list(const Case &test, const std::vector<hr::Record> &records, uint32_t written, uint32_t dropped,
                    uint32_t cfar_detections, uint32_t status, uint32_t missing, uint32_t ingest_sat,
                    uint32_t post_sat, const std::array<uint32_t, 64> &stats_in, uint32_t chirps, uint32_t pairs,
                    uint32_t frag_beats) {
    const uint64_t stats = test.list_address + 64 + 32ull * pairs;
    std::map<uint64_t, uint8_t> expected;
    auto put_word = [&](uint64_t address, uint32_t value) {
      for (int b = 0; b < 4; ++b) expected[address + b] = static_cast<uint8_t>(value >> (8 * b));
    };
    const uint32_t header[16] = {kMagic,
                                 test.frame_number,
                                 test.desc_tag,
                                 written,
                                 cfar_detections,
                                 dropped,
                                 status | (test.cfar_extra != 0 || dropped != 0 ? 16u : 0u),
                                 missing,
                                 ingest_sat,
                                 post_sat,
                                 test.cfar_extra,
                                 stats_in[kStatMapClamp],
                                 0, 0, 0, 0};
    for (int w = 0; w < 16; ++w) put_word(test.list_address + 4 * w, header[w]);
    for (uint32_t i = 0; i < written; ++i) {
      uint8_t bytes[16];
      hr::pack_record(records[i], bytes);
      for (int b = 0; b < 16; ++b) expected[test.list_address + 64 + 16 * i + b] = bytes[b];
    }
    if (written % 2 == 1) {
      for (int b = 0; b < 16; ++b) expected[test.list_address + 64 + 16 * written + b] = 0;
    }
    // The block comes from the event collector, except the words the report writer fills
    for (int w = 0; w < 64; ++w) {
      uint32_t value = stats_in[w];
      if (w == 28) value = cfar_detections;
      if (w == 29) value = written;
      if (w == 53) value = test.frame_number & 0xFFFFu;
      if (w == 54) value = test.desc_tag & 0xFFFFu;
      put_word(stats + 4 * w, value);
    }
    for (uint32_t w = 0; w < 8 * frag_beats; ++w) {
      put_word(stats + 256 + 4 * w, w < chirps / 8 ? frag_[w] : 0);
    }

    // Every expected byte written, nothing else
    size_t mismatches = 0;
    for (const auto &entry : expected) {
      const auto found = memory_.find(entry.first);
      const bool ok = found != memory_.end() && found->second == entry.second;
      if (!ok && mismatches++ < 8) {
        checker_.check(false, "%s: byte at offset 0x%llx is %s0x%02x, expected 0x%02x",
                       test.label.c_str(),
                       static_cast<unsigned long long>(entry.first - test.list_address),
                       found == memory_.end() ? "unwritten " : "",
                       found == memory_.end() ? kFill : found->second, entry.second);
      }
    }
    checker_.check(mismatches == 0, "%s: %zu bytes differ from the layout", test.label.c_str(),
                   mismatches);
    checker_.check(memory_.size() == expected.size(),
                   "%s: %zu bytes written, %zu expected", test.label.c_str(), memory_.size(),
                   expected.size());
  }

  // Check the writer went idle in time, release the abort and check it stays idle
  // A writer that has sent its header may wait for the response until header_wait.
  void finish_abort(const Case &test, uint64_t abort_cycle, uint64_t settled, uint64_t idle, uint64_t header_wait) {
    const uint64_t from = std::max(abort_cycle, settled);
    checker_.check(idle <= std::max(from + kAbortIdleCycles, header_wait),
                   "%s: busy fell %llu cycles after the abort and its owed beats", test.label.c_str(),
                   static_cast<unsigned long long>(idle - from));
    checker_.check(pending_beats_.empty(), "%s: %zu beats beyond the accepted commands", test.label.c_str(),
                   pending_beats_.size());
    checker_.progress("%s: idle %llu cycles after the abort, %llu after its last owed beat, responses done "
                      "%llu cycles after the abort",
                      test.label.c_str(), static_cast<unsigned long long>(idle - abort_cycle),
                      static_cast<unsigned long long>(idle - std::min(idle, settled)),
                      static_cast<unsigned long long>(cycle_ - abort_cycle));
    // Hold the abort for at least three cycles, as the sequencer does
    for (uint64_t i = 2 + random_.below(6); i > 0; i--) {
      tick();
      checker_.check(!top_.busy && !top_.wr_cmd_valid && !top_.wr_beat_valid, "%s: active during the abort",
                     test.label.c_str());
    }
    top_.abort_active = 0;
    for (int i = 0; i < 4; ++i) {
      tick();
      checker_.check(!top_.busy && !top_.wr_cmd_valid && !top_.wr_beat_valid && !top_.frame_done,
                     "%s: active after the abort", test.label.c_str());
    }
  }

 public:
  uint64_t aborts_with_writes_ = 0;

 private:
  bool all_responded() const {
    return tag_count_ == 0 && aw_queue_.empty() && responses_.empty() && retired_.empty();
  }

  // Every burst before the header has its response
  bool body_responded() const {
    for (const Burst &burst : bursts_) {
      if (!burst.header) return false;
    }
    for (const auto &entry : aw_queue_) {
      if (!entry.second) return false;
    }
    for (const auto &entry : responses_) {
      if (!entry.second) return false;
    }
    for (const Retired &entry : retired_) {
      if (!entry.header) return false;
    }
    return true;
  }

  Vtb top_;
  hr_unit::Checker &checker_;
  hr_unit::Random &random_;
  uint64_t cycle_ = 0;
  uint32_t frag_[kFragWords] = {};
  std::map<uint64_t, uint8_t> memory_;
  std::deque<Burst> bursts_;
  std::deque<std::pair<std::vector<uint8_t>, bool>> pending_beats_;
  std::deque<std::pair<uint64_t, bool>> aw_queue_;
  std::deque<std::pair<uint64_t, bool>> responses_;
  std::deque<Retired> retired_;
  int pending_cmds_ = 0;
  int tag_count_ = 0;
  std::deque<std::pair<uint64_t, bool>> count_due_;
  uint64_t counted_ = 0;
  uint64_t answered_total_ = 0;
  int early_answers_ = 0;
  uint64_t early_due_ = kNever;
  uint64_t unseen_answer_ = kNever;
  bool tag_closed_ = false;
  bool readable_ = false;
  bool answered_ = false;
  bool last_early_ = false;
  uint64_t header_due_ = kNever;
  uint64_t header_readable_ = kNever;
  uint64_t abort_cycle_ = kNever;
  uint64_t readable_delay_ = 3;
  size_t burst_count_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  hr_unit::Checker checker("report", kCycleLimit);
  hr_unit::Random random(0x5245'504f);
  Bench bench(checker, random);

  std::vector<Case> cases;
  {
    Case c;
    c.label = "capacity-two-peaks";
    c.list_address = 0x1'0000'0040;
    c.capacity = 50;
    c.detections = 40;
    c.second_peak_rate = 0.5;
    c.cfar_extra = 7;
    c.tx_count = 4;
    c.log2_doppler = 6;
    c.record_rate = 0.3;
    c.beat_ready_rate = 0.6;
    c.cmd_ready_rate = 0.5;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "odd-count";
    c.list_address = 0x2000;
    c.capacity = 4096;
    c.detections = 13;
    c.tx_count = 12;
    c.log2_doppler = 4;
    c.frame_number = 0xBEEF;
    c.desc_tag = 0x1234'5678;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "even-count";
    c.list_address = 0x3000;
    c.capacity = 4096;
    c.detections = 20;
    c.tx_count = 1;
    c.log2_doppler = 4;
    c.end_delay = 0;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "capacity-odd-full";
    c.list_address = 0x7FE0;
    c.capacity = 7;
    c.detections = 6;
    c.second_peak_rate = 1.0;
    c.cfar_extra = 0;
    c.tx_count = 3;
    c.log2_doppler = 8;
    c.beat_ready_rate = 0.3;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "long-bursts";
    c.list_address = 0x40'0000'0FE0;
    c.capacity = 4096;
    c.detections = 700;
    c.second_peak_rate = 0.2;
    c.tx_count = 4;
    c.log2_doppler = 8;
    c.record_rate = 1.0;
    c.beat_ready_rate = 0.9;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "header-waits";
    c.list_address = 0x9000;
    c.capacity = 16;
    c.detections = 9;
    c.tx_count = 2;
    c.log2_doppler = 5;
    c.others_delay = 3000;
    c.response_latency = 150;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "no-records";
    c.list_address = 0xA000;
    c.capacity = 100;
    c.detections = 0;
    c.cfar_extra = 0;
    c.tx_count = 1;
    c.log2_doppler = 5;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "capacity-one";
    c.list_address = 0xB000;
    c.capacity = 1;
    c.detections = 3;
    c.second_peak_rate = 1.0;
    c.cfar_extra = 2000;
    c.tx_count = 8;
    c.log2_doppler = 7;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "full-list";
    c.list_address = 0xFF'FFFE'0000;
    c.capacity = 4096;
    c.detections = 4096;
    c.second_peak_rate = 0.3;
    c.tx_count = 4;
    c.log2_doppler = 8;
    c.beat_ready_rate = 0.5;
    c.cmd_ready_rate = 0.5;
    cases.push_back(c);
  }
  {
    Case c;
    c.label = "reset-mid-frame";
    c.list_address = 0xC000;
    c.capacity = 300;
    c.detections = 200;
    c.tx_count = 2;
    c.log2_doppler = 6;
    c.reset_after = 180;
    cases.push_back(c);
    c.label = "after-reset";
    c.reset_after = 0;
    cases.push_back(c);
  }
  // Abort in the record stream, in the tail, and while the header waits, then run a clean frame
  for (uint64_t abort_after : {120ull, 330ull, 400ull, 470ull, 3400ull}) {
    Case c;
    c.label = "abort-" + std::to_string(abort_after);
    c.list_address = 0x7F'0000'0FC0ull;
    c.capacity = 500;
    c.detections = 300;
    c.second_peak_rate = 0.3;
    c.tx_count = 3;
    c.log2_doppler = 7;
    c.record_rate = 0.8;
    c.beat_ready_rate = 0.3;
    c.others_delay = 3000;
    c.response_latency = 60;
    c.abort_after = abort_after;
    cases.push_back(c);
    c.label = "after-abort-" + std::to_string(abort_after);
    c.abort_after = 0;
    cases.push_back(c);
  }
  // Abort around the header's response at several delays from the response to the readable bit
  // The frame is done when the response comes back no later than the cycle of the abort input, so
  // offsets 0 and -1 are the edges of the window. The list of the dropped cases is full, so that
  // their frame carries dropped records into the window.
  for (int delay : {1, 3, 6}) {
    for (int offset = -3; offset <= delay + 2; ++offset) {
      for (bool full : {false, true}) {
        if (full && offset != 0 && offset != -1 && offset != delay) continue;
        Case c;
        const std::string name = (offset < 0 ? "-" : "+") + std::to_string(offset < 0 ? -offset : offset);
        c.label = "abort-header" + name + "-delay" + std::to_string(delay) + (full ? "-dropped" : "");
        c.list_address = 0x12'3456'7800ull;
        c.capacity = full ? 24 : 64;
        c.detections = 40;
        c.tx_count = 2;
        c.log2_doppler = 5;
        c.response_latency = 30;
        c.readable_delay = delay;
        c.abort_near_header = true;
        c.header_offset = offset;
        cases.push_back(c);
        c.label = "after-" + c.label;
        c.abort_near_header = false;
        cases.push_back(c);
      }
    }
  }
  for (int i = 0; i < 12; ++i) {
    Case c;
    c.label = "random-" + std::to_string(i);
    c.list_address = (random.bits(35) << 5) & 0xFF'FFFF'FFE0ull;
    if (c.list_address > 0xFF'FFF0'0000ull) c.list_address -= 0x10'0000;
    c.capacity = 1 + static_cast<uint32_t>(random.below(i % 2 == 0 ? 40 : 4096));
    c.detections = static_cast<uint32_t>(random.below(i % 3 == 0 ? 60 : 600));
    c.second_peak_rate = static_cast<double>(random.below(100)) / 100.0;
    c.cfar_extra = static_cast<uint32_t>(random.below(3) == 0 ? random.below(100) : 0);
    c.tx_count = 1 + static_cast<uint32_t>(random.below(12));
    c.log2_doppler = 4 + static_cast<uint32_t>(random.below(5));
    while (c.tx_count << c.log2_doppler > 1024) c.log2_doppler--;
    c.record_rate = 0.05 + static_cast<double>(random.below(95)) / 100.0;
    c.cmd_ready_rate = 0.1 + static_cast<double>(random.below(90)) / 100.0;
    c.beat_ready_rate = 0.1 + static_cast<double>(random.below(90)) / 100.0;
    c.end_delay = static_cast<int>(random.below(20));
    c.others_delay = static_cast<int>(random.below(2000));
    c.response_latency = 5 + static_cast<int>(random.below(300));
    c.frame_number = static_cast<uint32_t>(random.bits(16));
    c.desc_tag = static_cast<uint32_t>(random.bits(32));
    cases.push_back(c);
  }

  // Answer the header as early as a memory port can, with the port's two-cycle count, once in one
  // burst and once split at a page end with the second command held back
  for (bool split : {false, true}) {
    Case c;
    c.label = split ? "header-fast-split" : "header-fast";
    c.list_address = split ? 0x3'0000'0FE0ull : 0x3'0000'0040ull;
    c.capacity = 16;
    c.detections = 12;
    c.cmd_ready_rate = split ? 0.2 : 0.5;
    c.response_latency = 1;
    c.readable_delay = 0;
    c.count_delay = 2;
    cases.push_back(c);
  }
  // Answer the header before the writer can see its count, which the bound checker must report
  for (int gap : {1, 0}) {
    Case c;
    c.label = "header-unseen-gap" + std::to_string(gap);
    c.list_address = 0x3'0000'2000ull;
    c.capacity = 16;
    c.detections = 12;
    c.response_latency = 1;
    c.readable_delay = 0;
    c.count_delay = 2;
    c.header_unseen_gap = gap;
    cases.push_back(c);
  }

  // Let exactly one assertion report through in a case that expects it, and stop at any other
  for (const Case &c : cases) {
    VerilatedContext &context = *Verilated::threadContextp();
    context.errorLimit(context.errorCount() + (c.header_unseen_gap >= 0 ? 2 : 1));
    bench.run(c);
  }
  checker.progress("%llu aborts with writes outstanding", static_cast<unsigned long long>(bench.aborts_with_writes_));
  checker.check(bench.aborts_with_writes_ >= 2, "too few aborts caught writes in flight");
  return checker.finish();
}

// Doppler engine testbench

#include <algorithm>
#include <cmath>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vtb.h"
#include "hr_model.h"
#include "hr_unit.h"

#ifndef DOPPLER_LEN_MAX
#define DOPPLER_LEN_MAX 256
#endif
#ifndef TX_MAX
#define TX_MAX 12
#endif

namespace {

constexpr uint32_t kTagGroupBase = 5;
constexpr uint32_t kBeatBytes = 32;
constexpr uint32_t kNumTags = 37;
constexpr uint64_t kCycleLimit = 6000000;
constexpr uint64_t kNever = ~uint64_t{0};
// Cycles from the abort input, which the engine registers, or from the last write beat it still
// owed, until busy falls
constexpr uint64_t kAbortIdleCycles = 3;

// One frame case
struct FrameCase {
  const char *name;
  uint32_t tx;
  uint32_t log2_doppler;
  uint32_t kept;
  uint32_t scale;
  uint32_t shift;
  uint32_t map_shift;
  uint32_t bank;
  double missing;          // chance that a fragment is missing
  uint32_t readable_delay;  // cycles from start until the buffer tag is readable
  double read_grant;        // chance per cycle that AR is taken and that an R beat is offered
  double write_grant;       // chance per cycle that AW and W are taken
  uint32_t latency;         // read latency and write-response latency in cycles
  uint32_t write_slots;     // outstanding writes the port allows the post class
  bool measure;             // report cycles per group
  uint64_t reset_after;     // reset this many cycles after start instead of finishing (0: run)
  bool phasor;              // rows hold full-scale square-wave phasors instead of noise
  bool flat_window;         // the frame's window bank holds 32767 everywhere
  uint64_t abort_after;     // abort this many cycles after start instead of finishing (0: run)
  double read_error;        // chance that a read beat carries an error response
};

// Memory model of one region
struct Region {
  uint64_t base = 0;
  std::vector<uint32_t> words;
  bool contains(uint64_t address, uint64_t bytes) const {
    return address >= base && address + bytes <= base + uint64_t(words.size()) * 4;
  }
  uint32_t &at(uint64_t address) { return words[(address - base) / 4]; }
};

struct ReadBurst {
  uint64_t address;
  uint32_t beats;
  uint32_t sent;
  uint64_t due;
};

struct WriteBurst {
  uint64_t address;
  uint32_t beats;
  uint32_t tag;
};

struct Response {
  uint64_t due;
};

class Bench {
 public:
  Bench() : top_(new Vtb), checker_("doppler", kCycleLimit), random_(20261) {}

  int run(const std::vector<FrameCase> &cases, bool whole_list) {
    reset(8);
    write_tables();
    for (const FrameCase &frame : cases) run_frame(frame);
    top_->final();
    // Require both ends of the map range from the whole case list, not from a chosen case
    checker_.check(!whole_list ||
                       (wide_cells_total_ > 0 && clamp_events_total_ > 0 && zero_clamps_total_ > 0),
                   "the cases reached %llu cells above 2**28, %llu map clamp events and %llu cells "
                   "clamped at 0, each must be above zero",
                   static_cast<unsigned long long>(wide_cells_total_),
                   static_cast<unsigned long long>(clamp_events_total_),
                   static_cast<unsigned long long>(zero_clamps_total_));
    checker_.progress("%llu read beats with an error response, %llu aborts with reads and %llu with writes "
                      "outstanding",
                      static_cast<unsigned long long>(read_errors_),
                      static_cast<unsigned long long>(aborts_with_reads_),
                      static_cast<unsigned long long>(aborts_with_writes_));
    return checker_.finish();
  }

 private:
  // ---------------------------------------------------------------------------
  // Clocking

  void settle() {
    top_->clk = 0;
    top_->eval();
  }

  void rise() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    checker_.count_cycle();
  }

  void idle_inputs() {
    top_->start = 0;
    top_->abort_active = 0;
    top_->table_req_valid = 0;
    top_->rd_cmd_ready = 0;
    top_->rd_beat_valid = 0;
    top_->wr_cmd_ready = 0;
    top_->wr_beat_ready = 0;
  }

  // Assert reset with a falling edge so the asynchronous reset acts before the first clock
  void reset(int cycles) {
    idle_inputs();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      settle();
      rise();
    }
    top_->rst_n = 1;
    read_queue_.clear();
    write_queue_.clear();
    write_beats_.clear();
    responses_.clear();
    beat_offered_ = false;
    frag_bits_ = 0;
    table_expect_.clear();
    table_pending_ = false;
  }

  // ---------------------------------------------------------------------------
  // Doppler window tables through the table port

  void table_access(bool write, uint32_t bank, uint32_t index, uint32_t data) {
    top_->table_req_valid = 1;
    top_->table_req_table = 1;
    top_->table_req_bank = bank;
    top_->table_req_write = write;
    top_->table_req_index = index;
    top_->table_req_data = data;
  }

  void write_tables() {
    checker_.progress("writing both Doppler window banks through the table port");
    write_bank(0, false);
    write_bank(1, false);
    read_back();
  }

  void write_bank(uint32_t bank, bool flat) {
    {
      for (uint32_t index = 0; index < 256; index++) {
        int16_t value;
        uint64_t pick = random_.below(16);
        if (flat || pick == 1) {
          value = 32767;
        } else if (pick == 0) {
          value = -32768;
        } else {
          value = int16_t(random_.bits(16));
        }
        tables_.doppler_window[bank][index] = value;
        // Random upper bits are written and must read back as zero
        uint32_t word = (uint32_t(random_.bits(16)) << 16) | uint16_t(value);
        for (;;) {
          if (random_.chance(0.3)) {
            top_->table_req_valid = 0;
          } else {
            table_access(true, bank, index, word);
          }
          settle();
          bool taken = top_->table_req_valid && top_->table_req_ready;
          check_table_response();
          rise();
          if (taken) break;
        }
        top_->table_req_valid = 0;
      }
    }
  }

  void read_back() {
    checker_.progress("reading back 64 window entries");
    for (int i = 0; i < 64; i++) {
      uint32_t bank = uint32_t(random_.below(2));
      uint32_t index = uint32_t(random_.below(256));
      for (;;) {
        table_access(false, bank, index, 0);
        settle();
        bool taken = top_->table_req_ready;
        check_table_response();
        rise();
        if (taken) break;
      }
      table_expect_.push_back(uint16_t(tables_.doppler_window[bank][index]));
      top_->table_req_valid = 0;
    }
    for (int i = 0; i < 8; i++) {
      settle();
      check_table_response();
      rise();
    }
    checker_.check(table_expect_.empty(), "%zu table reads never answered", table_expect_.size());
  }

  void check_table_response() {
    if (!top_->table_rsp_valid) return;
    if (!checker_.check(!table_expect_.empty(), "table response without a read")) return;
    uint32_t expected = table_expect_.front();
    table_expect_.pop_front();
    checker_.check(top_->table_rsp_data == expected, "table read returned %08x, expected %08x",
                   top_->table_rsp_data, expected);
  }

  // ---------------------------------------------------------------------------
  // One frame

  void run_frame(const FrameCase &frame) {
    frame_ = frame;
    desc_ = hr::Descriptor();
    desc_.tx_count = frame.tx;
    desc_.log2_doppler = frame.log2_doppler;
    desc_.kept_bins = frame.kept;
    desc_.doppler_scale = frame.scale;
    desc_.doppler_shift = frame.shift;
    desc_.map_shift = frame.map_shift;
    desc_.bank_doppler_window = frame.bank != 0;
    channels_ = desc_.channels();
    doppler_ = desc_.doppler();
    groups_ = desc_.groups();
    chirps_ = desc_.chirps();
    slot_bytes_ = uint64_t(channels_) * doppler_ * 64;
    checker_.progress("%s: T %u, D %u, K %u, V %u, %u groups, missing %.2f, scale %02x, shift %u, "
                      "map shift %u, bank %u",
                      frame.name, frame.tx, doppler_, frame.kept, channels_, groups_, frame.missing,
                      frame.scale, frame.shift, frame.map_shift, frame.bank);

    if (frame.flat_window) {
      checker_.progress("%s: flat window in bank %u", frame.name, frame.bank);
      write_bank(frame.bank, true);
    }
    build_memory();
    build_expected();
    clear_frame_state();

    // Start the frame with the buffer tag still open
    cube_tag_ = uint32_t(random_.below(2));
    top_->tx_count = frame.tx;
    top_->log2_doppler = frame.log2_doppler;
    top_->kept_bins = frame.kept;
    top_->doppler_scale = frame.scale;
    top_->doppler_shift = frame.shift;
    top_->map_shift = frame.map_shift;
    top_->bank_doppler_window = frame.bank;
    top_->desc_fill = uint32_t(random_.bits(32));
    top_->cube_base = cube_.base >> 12;
    top_->spare_base = spare_.base >> 12;
    top_->cube_tag = cube_tag_;
    readable_noise_ = random_.bits(kNumTags) & ~(uint64_t{1} << cube_tag_);
    top_->tag_readable = readable_noise_;
    top_->start = 1;
    settle();
    rise();
    top_->start = 0;
    start_cycle_ = cycle_;

    while (!frame_done_) {
      drive_and_step();
      if (frame.abort_after != 0 && cycle_ - start_cycle_ >= frame.abort_after) {
        abort_frame();
        return;
      }
      if (frame.reset_after != 0 && cycle_ - start_cycle_ >= frame.reset_after) {
        checker_.progress("%s: reset in mid-frame at cycle %llu", frame.name,
                          static_cast<unsigned long long>(cycle_ - start_cycle_));
        reset(4);
        // Take a table request in the first cycle after reset, it must wait for the block
        table_access(false, 0, 7, 0);
        settle();
        bool taken = top_->table_req_ready;
        rise();
        top_->table_req_valid = 0;
        checker_.check(!taken, "table request taken in the first cycle after reset");
        checker_.check(!top_->busy, "engine busy after reset");
        // Table contents are undefined after reset, so both banks are written again
        write_tables();
        return;
      }
    }
    finish_frame();
  }

  void build_memory() {
    // Place the cube high in the address space and the spare region elsewhere
    cube_.base = 0xA1'2340'0000ull + (uint64_t(random_.below(64)) << 12);
    spare_.base = 0x3C'DEF0'0000ull + (uint64_t(random_.below(64)) << 12);
    cube_.words.resize(size_t(slot_bytes_ / 4) * groups_);
    spare_.words.resize(size_t(slot_bytes_ / 4));
    for (uint32_t &word : cube_.words) word = uint32_t(random_.bits(32));
    for (uint32_t &word : spare_.words) word = uint32_t(random_.bits(32));
    if (frame_.phasor) fill_phasors();
    original_ = cube_.words;

    // Mark some fragments missing, and one MMIC dead for a run of chirps
    fragments_.assign(chirps_, 0xF);
    for (uint32_t chirp = 0; chirp < chirps_; chirp++) {
      for (uint32_t mmic = 0; mmic < 4; mmic++) {
        if (random_.chance(frame_.missing)) fragments_[chirp] &= ~(1u << mmic);
      }
    }
    if (frame_.missing > 0) {
      uint32_t first = uint32_t(random_.below(chirps_ / 2));
      for (uint32_t chirp = first; chirp < first + chirps_ / 4; chirp++) fragments_[chirp] &= ~4u;
    }
  }

  // Rotate a full-scale square-wave phasor along Doppler, which drives the FFT into saturation
  void fill_phasors() {
    for (uint32_t group = 0; group < groups_; group++) {
      for (uint32_t channel = 0; channel < channels_; channel++) {
        for (uint32_t bin = 0; bin < 16; bin++) {
          double cycles = 1 + 3 * ((channel + bin) % 20);
          double phase = 0.4 * (bin % 4);
          for (uint32_t doppler = 0; doppler < doppler_; doppler++) {
            double angle = 2 * M_PI * cycles * doppler / doppler_ + phase;
            uint16_t re = std::cos(angle) >= 0 ? 32767 : uint16_t(-32767);
            uint16_t im = std::sin(angle) >= 0 ? 32767 : uint16_t(-32767);
            cube_.at(row_address(group, channel, doppler) + 4 * bin) = re | (uint32_t(im) << 16);
          }
        }
      }
    }
  }

  uint64_t row_address(uint32_t group, uint32_t channel, uint32_t doppler) const {
    return cube_.base + ((uint64_t(group) * channels_ + channel) * doppler_ + doppler) * 64;
  }

  uint64_t output_slot(uint32_t group) const {
    return group == 0 ? spare_.base : cube_.base + uint64_t(group - 1) * slot_bytes_;
  }

  void build_expected() {
    // Zero the rows of missing fragments for the model
    hr::Cube cube;
    cube.channels = channels_;
    cube.doppler = doppler_;
    cube.kept = frame_.kept;
    cube.data.resize(size_t(channels_) * doppler_ * frame_.kept);
    for (uint32_t group = 0; group < groups_; group++) {
      for (uint32_t channel = 0; channel < channels_; channel++) {
        uint32_t position = channel / 16;
        uint32_t mmic = (channel % 16) / 4;
        for (uint32_t doppler = 0; doppler < doppler_; doppler++) {
          uint32_t chirp = doppler * frame_.tx + position;
          bool present = (fragments_[chirp] >> mmic) & 1;
          uint64_t row = row_address(group, channel, doppler);
          for (uint32_t bin = 0; bin < 16; bin++) {
            uint32_t word = cube_.at(row + 4 * bin);
            hr::Cplx value;
            if (present) {
              value.re = int16_t(word & 0xFFFF);
              value.im = int16_t(word >> 16);
            }
            cube.at(channel, doppler, group * 16 + bin) = value;
          }
        }
      }
    }
    counts_ = hr::ChainCounts();
    expected_ = hr::doppler_frame(cube, desc_, tables_, &counts_);

  }

  void clear_frame_state() {
    frame_done_ = false;
    readable_ = false;
    map_seen_.assign(size_t(frame_.kept) * doppler_, 0);
    map_value_.assign(size_t(frame_.kept) * doppler_, 0);
    spare_writes_.assign(spare_.words.size() / 8, 0);
    cube_writes_.assign(cube_.words.size() / 8, 0);
    slot_written_.assign(groups_, false);
    slot_reads_pending_.assign(groups_, 0);
    tag_commands_.assign(groups_, 0);
    tag_closed_.assign(groups_, false);
    group_done_cycle_.assign(groups_, 0);
    groups_done_ = 0;
    table_reads_ = 0;
    sat_events_ = 0;
    clamp_events_ = 0;
    first_read_cycle_ = 0;
    read_commands_ = 0;
    write_commands_ = 0;
  }

  // ---------------------------------------------------------------------------
  // Memory and table traffic in one cycle

  void drive_and_step() {
    // Follow the engine's abort flop, which takes the input one cycle late
    const bool abort_flop = abort_input_q_;
    abort_input_q_ = top_->abort_active != 0;

    // Open the buffer tag late
    if (!readable_ && cycle_ - start_cycle_ >= frame_.readable_delay) readable_ = true;
    top_->tag_readable = readable_noise_ | (readable_ ? uint64_t{1} << cube_tag_ : 0);

    // Random table reads during the frame, each held until taken
    if (!table_pending_ && random_.chance(0.002)) {
      table_pending_ = true;
      table_bank_ = uint32_t(random_.below(2));
      table_index_ = uint32_t(random_.below(256));
    }
    if (table_pending_) {
      table_access(false, table_bank_, table_index_, 0);
    } else {
      top_->table_req_valid = 0;
    }

    // Offer the next read beat once its burst is due
    if (!beat_offered_ && !read_queue_.empty() && read_queue_.front().due <= cycle_ &&
        random_.chance(frame_.read_grant)) {
      ReadBurst &burst = read_queue_.front();
      uint64_t address = burst.address + uint64_t(burst.sent) * kBeatBytes;
      for (int word = 0; word < 8; word++) top_->rd_beat_data[word] = cube_.at(address + 4 * word);
      top_->rd_beat_last = burst.sent + 1 == burst.beats;
      top_->rd_beat_error = random_.chance(frame_.read_error) ? 1 : 0;
      read_errors_ += top_->rd_beat_error;
      beat_offered_ = true;
    }
    top_->rd_beat_valid = beat_offered_;
    top_->rd_cmd_ready = read_outstanding() < 64 && random_.chance(frame_.read_grant);
    top_->wr_cmd_ready = write_queue_.size() + responses_.size() < frame_.write_slots &&
                         random_.chance(frame_.write_grant);
    top_->wr_beat_ready = random_.chance(frame_.write_grant);
    top_->frag_read_bits = frag_bits_;

    settle();

    // Request nothing and report nothing while an abort runs, and take every read beat
    if (abort_flop) {
      checker_.check(!top_->rd_cmd_valid && (!top_->wr_cmd_valid || write_beats_ahead()),
                     "request during the abort other than the command of a begun burst");
      checker_.check(top_->rd_beat_ready, "read beat refused during the abort");
      checker_.check(!top_->map_wr_valid && !top_->group_done_valid && !top_->tag_close_valid &&
                         !top_->frame_done,
                     "map, group, tag or frame event during the abort");
      checker_.check(!top_->map_clamp_event, "map clamp event during the abort");
    }

    // Observe every transfer of this cycle
    if (table_pending_ && top_->table_req_ready) {
      table_expect_.push_back(uint16_t(tables_.doppler_window[table_bank_][table_index_]));
      table_pending_ = false;
      table_reads_++;
    }
    check_table_response();
    if (top_->rd_cmd_valid) {
      checker_.check(readable_, "read command while the buffer tag is open");
    }
    if (top_->rd_cmd_valid && top_->rd_cmd_ready) take_read_command();
    if (top_->rd_beat_valid && top_->rd_beat_ready) take_read_beat();
    if (top_->wr_cmd_valid && top_->wr_cmd_ready) take_write_command();
    if (top_->wr_beat_valid && top_->wr_beat_ready) take_write_beat();
    if (top_->tag_close_valid) take_tag_close();
    if (top_->map_wr_valid) take_map_write();
    if (top_->map_clamp_event) {
      checker_.check(top_->map_wr_valid, "map clamp event without a map write");
      clamp_events_++;
    }
    if (top_->group_done_valid) take_group_done();
    sat_events_ += top_->sat_event_count;
    if (top_->frag_read_enable) {
      uint32_t chirp = top_->frag_read_chirp;
      if (checker_.check(chirp < chirps_, "fragment map read of chirp %u beyond %u", chirp, chirps_)) {
        frag_bits_ = fragments_[chirp];
      }
    }
    if (top_->frame_done) frame_done_ = true;

    rise();
    retire_responses();
  }

  uint32_t read_outstanding() const { return uint32_t(read_queue_.size()); }

  // Write beats of accepted commands that have not arrived yet
  uint64_t write_beats_owed() const {
    uint64_t owed = 0;
    for (const WriteBurst &burst : write_queue_) owed += burst.beats;
    return owed - std::min<uint64_t>(owed, write_beats_.size());
  }

  // Beats taken ahead of their command
  bool write_beats_ahead() const {
    uint64_t commanded = 0;
    for (const WriteBurst &burst : write_queue_) commanded += burst.beats;
    return write_beats_.size() > commanded;
  }

  // Abort in mid-frame, answer what is outstanding, and check the engine goes quiet and idle
  void abort_frame() {
    checker_.progress("%s: abort at cycle %llu with %zu read bursts, %llu write beats owed and %zu write "
                      "responses outstanding",
                      frame_.name, static_cast<unsigned long long>(cycle_ - start_cycle_), read_queue_.size(),
                      static_cast<unsigned long long>(write_beats_owed()), responses_.size());
    aborts_with_reads_ += read_queue_.empty() ? 0 : 1;
    aborts_with_writes_ += write_queue_.empty() && write_beats_.empty() && responses_.empty() ? 0 : 1;
    top_->abort_active = 1;
    const uint64_t abort_cycle = cycle_;
    uint64_t settled = kNever;
    uint64_t idle = kNever;
    while (cycle_ - abort_cycle < 200000) {
      if (settled == kNever && write_queue_.empty() && write_beats_.empty()) settled = cycle_;
      if (idle == kNever && !top_->busy) idle = cycle_;
      if (read_queue_.empty() && responses_.empty() && idle != kNever) break;
      drive_and_step();
    }
    checker_.check(read_queue_.empty() && responses_.empty(), "responses still due after the abort");
    checker_.check(write_queue_.empty() && write_beats_.empty(),
                   "abort left %zu write commands and %zu beats unmatched", write_queue_.size(),
                   write_beats_.size());
    const uint64_t from = std::max(abort_cycle, settled);
    checker_.check(idle != kNever && idle <= from + kAbortIdleCycles,
                   "busy fell %llu cycles after the abort and its owed beats",
                   static_cast<unsigned long long>(idle == kNever ? 0 : idle - from));
    checker_.progress("%s: idle %llu cycles after the abort, %llu after its last owed write beat, "
                      "responses done %llu cycles after the abort",
                      frame_.name, static_cast<unsigned long long>(idle - abort_cycle),
                      static_cast<unsigned long long>(idle - std::min(idle, settled)),
                      static_cast<unsigned long long>(cycle_ - abort_cycle));

    // Hold the abort for at least three cycles, as the sequencer does, then release it and check
    // the engine stays idle
    for (uint64_t i = 2 + random_.below(6); i > 0; i--) {
      drive_and_step();
      checker_.check(!top_->busy, "busy again during the abort");
    }
    top_->abort_active = 0;
    settle();
    checker_.check(!top_->busy && !top_->rd_cmd_valid && !top_->wr_cmd_valid && !top_->wr_beat_valid,
                   "engine active after the abort");
    rise();
    abort_input_q_ = false;
  }

  uint32_t slot_of(uint64_t address) const { return uint32_t((address - cube_.base) / slot_bytes_); }

  void take_read_command() {
    uint64_t address = top_->rd_cmd_address;
    uint32_t beats = top_->rd_cmd_beats_minus_one + 1;
    read_commands_++;
    if (first_read_cycle_ == 0) first_read_cycle_ = cycle_;
    bool inside = cube_.contains(address, uint64_t(beats) * kBeatBytes);
    checker_.check(inside, "read of %u beats at %010llx outside the cube buffer", beats,
                   static_cast<unsigned long long>(address));
    if (!inside) return;
    uint32_t slot = slot_of(address);
    checker_.check(!slot_written_[slot], "read of slot %u after a write to it", slot);
    slot_reads_pending_[slot] += beats;
    uint64_t due = cycle_ + frame_.latency + random_.below(frame_.latency / 4 + 1);
    read_queue_.push_back({address, beats, 0, due});
  }

  void take_read_beat() {
    ReadBurst &burst = read_queue_.front();
    slot_reads_pending_[slot_of(burst.address)]--;
    burst.sent++;
    beat_offered_ = false;
    if (burst.sent == burst.beats) read_queue_.pop_front();
  }

  // Check that a write lands in the output slot of its group tag
  void take_write_command() {
    uint64_t address = top_->wr_cmd_address;
    uint32_t beats = top_->wr_cmd_beats_minus_one + 1;
    uint32_t tag = top_->wr_cmd_tag;
    write_commands_++;
    bool group_tag = tag >= kTagGroupBase && tag < kTagGroupBase + groups_;
    if (!checker_.check(group_tag, "write with tag %u, not a group tag of the frame", tag)) return;
    uint32_t group = tag - kTagGroupBase;
    uint64_t slot = output_slot(group);
    bool inside = address >= slot && address + uint64_t(beats) * kBeatBytes <= slot + slot_bytes_;
    checker_.check(inside, "group %u write at %010llx outside its output slot", group,
                   static_cast<unsigned long long>(address));
    checker_.check(!tag_closed_[group], "group %u write after its tag closed", group);
    if (group > 0) {
      checker_.check(slot_reads_pending_[group - 1] == 0,
                     "group %u writes slot %u with %u read beats still owed", group, group - 1,
                     slot_reads_pending_[group - 1]);
      slot_written_[group - 1] = true;
    }
    tag_commands_[group]++;
    write_queue_.push_back({address, beats, tag});
    match_writes();
  }

  void take_write_beat() {
    std::array<uint32_t, 8> data;
    for (int word = 0; word < 8; word++) data[word] = top_->wr_beat_data[word];
    write_beats_.push_back({data, top_->wr_beat_last != 0});
    match_writes();
  }

  // Apply a burst once its command and all its beats have arrived
  void match_writes() {
    while (!write_queue_.empty() && write_beats_.size() >= write_queue_.front().beats) {
      WriteBurst burst = write_queue_.front();
      write_queue_.pop_front();
      for (uint32_t beat = 0; beat < burst.beats; beat++) {
        auto [data, last] = write_beats_.front();
        write_beats_.pop_front();
        checker_.check(last == (beat + 1 == burst.beats), "burst of %u beats has last on beat %u",
                       burst.beats, beat);
        uint64_t address = burst.address + uint64_t(beat) * kBeatBytes;
        Region &region = burst.tag == kTagGroupBase ? spare_ : cube_;
        std::vector<uint8_t> &writes = burst.tag == kTagGroupBase ? spare_writes_ : cube_writes_;
        if (!region.contains(address, kBeatBytes)) continue;
        writes[(address - region.base) / kBeatBytes]++;
        for (int word = 0; word < 8; word++) region.at(address + 4 * word) = data[word];
      }
      responses_.push_back({cycle_ + frame_.latency});
    }
  }

  void retire_responses() {
    while (!responses_.empty() && responses_.front().due <= cycle_) responses_.pop_front();
  }

  void take_tag_close() {
    uint32_t tag = top_->tag_close_tag;
    bool group_tag = tag >= kTagGroupBase && tag < kTagGroupBase + groups_;
    if (!checker_.check(group_tag, "tag close of %u, not a group tag of the frame", tag)) return;
    uint32_t group = tag - kTagGroupBase;
    checker_.check(!tag_closed_[group], "group %u tag closed twice", group);
    checker_.check(tag_commands_[group] > 0, "group %u tag closed before any write", group);
    tag_closed_[group] = true;
    tag_close_commands_[group] = tag_commands_[group];
  }

  void take_map_write() {
    uint32_t address = top_->map_wr_address;
    if (!checker_.check(address < map_seen_.size(), "map write at %u beyond %zu cells", address,
                        map_seen_.size())) {
      return;
    }
    map_seen_[address]++;
    map_value_[address] = top_->map_wr_value;
  }

  void take_group_done() {
    uint32_t group = top_->group_done_group;
    checker_.check(group == groups_done_, "group done %u, expected group %u", group, groups_done_);
    if (group >= groups_) return;
    group_done_cycle_[group] = cycle_;
    // Every cell of the group has its map entry by now
    uint32_t missing = 0;
    for (uint32_t cell = group * 16 * doppler_; cell < (group + 1) * 16 * doppler_; cell++) {
      if (map_seen_[cell] == 0) missing++;
    }
    checker_.check(missing == 0, "group %u done with %u map cells unwritten", group, missing);
    groups_done_++;
  }

  // ---------------------------------------------------------------------------
  // Frame results against the model

  void finish_frame() {
    uint64_t frame_cycles = cycle_ - start_cycle_;
    // Let write responses drain
    for (int i = 0; i < int(frame_.latency) + 8; i++) {
      idle_inputs();
      top_->tag_readable = readable_noise_ | (uint64_t{1} << cube_tag_);
      settle();
      checker_.check(!top_->rd_cmd_valid && !top_->wr_cmd_valid && !top_->wr_beat_valid &&
                         !top_->map_wr_valid,
                     "traffic after frame done");
      rise();
      retire_responses();
    }
    checker_.check(write_queue_.empty() && write_beats_.empty(),
                   "unmatched writes at frame end: %zu commands, %zu beats", write_queue_.size(),
                   write_beats_.size());
    checker_.check(read_queue_.empty(), "read bursts still owed at frame end");
    checker_.check(groups_done_ == groups_, "%u of %u groups done", groups_done_, groups_);
    for (uint32_t group = 0; group < groups_; group++) {
      checker_.check(tag_closed_[group], "group %u tag never closed", group);
      checker_.check(tag_close_commands_[group] == tag_commands_[group],
                     "group %u: %u commands before its tag closed, %u in all", group,
                     tag_close_commands_[group], tag_commands_[group]);
    }

    // Check the Doppler output at its DRAM addresses, each beat written once
    uint64_t value_errors = 0;
    uint64_t values = 0;

    for (uint32_t group = 0; group < groups_; group++) {
      uint64_t slot = output_slot(group);
      Region &region = group == 0 ? spare_ : cube_;
      for (uint32_t bin = 0; bin < 16; bin++) {
        for (uint32_t k = 0; k < doppler_; k++) {
          for (uint32_t channel = 0; channel < channels_; channel++) {
            uint64_t address = slot + ((uint64_t(bin) * doppler_ + k) * channels_ + channel) * 4;
            const hr::Cplx &value = expected_.at(channel, group * 16 + bin, k);
            uint32_t word = uint32_t(uint16_t(value.re)) | (uint32_t(uint16_t(value.im)) << 16);
            values++;
            if (region.at(address) != word) {
              value_errors++;
              checker_.check(false, "group %u bin %u Doppler %u channel %u: %08x, expected %08x",
                             group, bin, k, channel, region.at(address), word);
            }
          }
        }
      }
    }
    checker_.progress("%s: %llu of %llu Doppler output values differ", frame_.name,
                      static_cast<unsigned long long>(value_errors),
                      static_cast<unsigned long long>(values));
    checker_.check(value_errors == 0, "%llu of %llu Doppler output values differ",
                   static_cast<unsigned long long>(value_errors),
                   static_cast<unsigned long long>(values));
    uint64_t rewrites = 0;
    for (uint8_t count : spare_writes_) rewrites += count != 1;
    for (size_t beat = 0; beat < cube_writes_.size(); beat++) {
      bool output = beat < (groups_ - 1) * slot_bytes_ / kBeatBytes;
      rewrites += output ? cube_writes_[beat] != 1 : cube_writes_[beat] != 0;
    }
    checker_.check(rewrites == 0, "%llu output beats written other than once",
                   static_cast<unsigned long long>(rewrites));

    // Last slot keeps its range rows
    size_t last_slot = size_t((groups_ - 1) * slot_bytes_ / 4);
    bool kept = std::equal(cube_.words.begin() + last_slot, cube_.words.end(),
                           original_.begin() + last_slot);
    checker_.check(kept, "slot %u range rows changed", groups_ - 1);

    // Map written once per cell with the model's log2 power
    uint64_t map_errors = 0;
    for (size_t cell = 0; cell < map_seen_.size(); cell++) {
      if (map_seen_[cell] != 1 || map_value_[cell] != expected_.map[cell]) {
        map_errors++;
        checker_.check(false, "map cell %zu written %u times, value %u, expected %u", cell,
                       map_seen_[cell], map_value_[cell], expected_.map[cell]);
      }
    }
    checker_.progress("%s: %llu of %zu map cells wrong, saturation events %llu against %llu in the model",
                      frame_.name, static_cast<unsigned long long>(map_errors), map_seen_.size(),
                      static_cast<unsigned long long>(sat_events_),
                      static_cast<unsigned long long>(counts_.doppler_saturation));
    checker_.check(map_errors == 0, "%llu of %zu map cells wrong",
                   static_cast<unsigned long long>(map_errors), map_seen_.size());
    checker_.check(sat_events_ == counts_.doppler_saturation,
                   "saturation events %llu, model %llu",
                   static_cast<unsigned long long>(sat_events_),
                   static_cast<unsigned long long>(counts_.doppler_saturation));
    checker_.check(clamp_events_ == counts_.map_clamp, "map clamp events %llu, model %llu",
                   static_cast<unsigned long long>(clamp_events_),
                   static_cast<unsigned long long>(counts_.map_clamp));
    count_ranges();

    checker_.progress("%s: done in %llu cycles, %llu values, %zu map cells, %llu saturation events, "
                      "%llu read and %llu write bursts, %llu table reads during the frame",
                      frame_.name, static_cast<unsigned long long>(frame_cycles),
                      static_cast<unsigned long long>(values), map_seen_.size(),
                      static_cast<unsigned long long>(sat_events_),
                      static_cast<unsigned long long>(read_commands_),
                      static_cast<unsigned long long>(write_commands_),
                      static_cast<unsigned long long>(table_reads_));
    if (frame_.measure) report_rate(frame_cycles);
    if (frame_.flat_window) write_tables();
  }

  // Count the cells of the model's map above 2**28 and those clamped at 0
  // Below 2**28 the exponent and leading-one position sum to at most 27, which bounds the value
  // before the shift at 27 * 2048 + 2047 + 17. A cell clamped at 0 is counted as neither.
  void count_ranges() {
    constexpr int64_t kWideLevel = 27 * 2048 + 2047 + 17;
    uint64_t wide = 0;
    uint64_t zero = 0;
    uint16_t lowest = 65535;
    uint16_t highest = 0;
    for (uint16_t value : expected_.map) {
      lowest = std::min(lowest, value);
      highest = std::max(highest, value);
      if (value > 0 && int64_t(value) + 2048 * int64_t(frame_.map_shift) > kWideLevel) wide++;
      if (value == 0 && frame_.map_shift > 0) zero++;
    }
    checker_.progress("%s: map %u to %u, %llu cells above 2**28, %llu map clamp events, %llu cells "
                      "clamped at 0",
                      frame_.name, lowest, highest, static_cast<unsigned long long>(wide),
                      static_cast<unsigned long long>(clamp_events_),
                      static_cast<unsigned long long>(zero));
    wide_cells_total_ += wide;
    clamp_events_total_ += clamp_events_;
    zero_clamps_total_ += zero;
  }

  void report_rate(uint64_t frame_cycles) {
    uint64_t compute = uint64_t(16) * channels_ * doppler_ / 2;
    uint64_t run_cycles = frame_cycles - (first_read_cycle_ - start_cycle_);
    std::string steps;
    for (uint32_t group = 1; group < groups_; group++) {
      steps += " " + std::to_string(group_done_cycle_[group] - group_done_cycle_[group - 1]);
    }
    double steady = groups_ > 1 ? double(group_done_cycle_[groups_ - 1] - group_done_cycle_[0]) /
                                      (groups_ - 1)
                                : 0.0;
    checker_.progress("%s: rate D %u V %u: compute %llu cycles per group, measured %.0f per group "
                      "between group-done pulses (%.1f %%), %.0f per group over the frame from the "
                      "first read; intervals%s",
                      frame_.name, doppler_, channels_, static_cast<unsigned long long>(compute),
                      steady, 100.0 * double(compute) / steady, double(run_cycles) / groups_,
                      steps.c_str());
  }

  std::unique_ptr<Vtb> top_;
  hr_unit::Checker checker_;
  hr_unit::Random random_;
  uint64_t cycle_ = 0;

  hr::Tables tables_;
  hr::Descriptor desc_;
  hr::ChainCounts counts_;
  hr::DopplerOut expected_;
  FrameCase frame_{};
  uint32_t channels_ = 0, doppler_ = 0, groups_ = 0, chirps_ = 0;
  uint64_t slot_bytes_ = 0;

  Region cube_;
  Region spare_;
  std::vector<uint32_t> original_;
  std::vector<uint8_t> fragments_;
  uint32_t frag_bits_ = 0;
  uint32_t cube_tag_ = 0;
  uint64_t readable_noise_ = 0;
  bool readable_ = false;
  uint64_t start_cycle_ = 0;
  uint64_t first_read_cycle_ = 0;
  bool frame_done_ = false;

  std::deque<ReadBurst> read_queue_;
  bool beat_offered_ = false;
  bool abort_input_q_ = false;
  std::deque<WriteBurst> write_queue_;
  std::deque<std::pair<std::array<uint32_t, 8>, bool>> write_beats_;
  std::deque<Response> responses_;
  std::deque<uint32_t> table_expect_;
  bool table_pending_ = false;
  uint32_t table_bank_ = 0;
  uint32_t table_index_ = 0;
  uint64_t table_reads_ = 0;

  std::vector<uint8_t> map_seen_;
  std::vector<uint16_t> map_value_;
  std::vector<uint8_t> spare_writes_;
  std::vector<uint8_t> cube_writes_;
  std::vector<bool> slot_written_;
  std::vector<uint32_t> slot_reads_pending_;
  std::vector<uint32_t> tag_commands_;
  std::map<uint32_t, uint32_t> tag_close_commands_;
  std::vector<bool> tag_closed_;
  std::vector<uint64_t> group_done_cycle_;
  uint32_t groups_done_ = 0;
  uint64_t sat_events_ = 0;
  uint64_t clamp_events_ = 0;
  uint64_t wide_cells_total_ = 0;
  uint64_t clamp_events_total_ = 0;
  uint64_t zero_clamps_total_ = 0;
  uint64_t read_commands_ = 0;
  uint64_t write_commands_ = 0;
  uint64_t read_errors_ = 0;
  uint64_t aborts_with_reads_ = 0;
  uint64_t aborts_with_writes_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  // name, T, log2 D, K, scale, shift, map shift, bank, missing, readable delay,
  // read grant, write grant, latency, write slots, measure, reset after, phasor, flat window,
  // abort after, read error chance
#if DOPPLER_LEN_MAX >= 256 && TX_MAX >= 12
  std::vector<FrameCase> cases = {
      {"d64_v48_abort_reads", 3, 6, 48, 0x2A, 4, 4, 1, 0.10, 50, 0.5, 0.5, 144, 18, false, 0, false, false, 700, 0.0},
      {"d128_v48_abort_writes", 3, 7, 32, 0x55, 6, 8, 0, 0.10, 20, 0.6, 0.3, 80, 18, false, 0, false, false, 60000, 0.0},
      {"d32_v192_abort_writes", 12, 5, 32, 0x1F, 2, 1, 1, 0.10, 20, 0.6, 0.3, 60, 18, false, 0, false, false, 40001, 0.0},
      {"d32_v192_read_errors", 12, 5, 32, 0x1F, 2, 1, 1, 0.10, 20, 0.6, 0.6, 60, 18, false, 0, false, false, 0, 0.05},
      {"d16_v48_abort_wait", 3, 4, 64, 0x00, 0, 0, 1, 0.10, 3000, 0.6, 0.6, 50, 18, false, 0, false, false, 1000, 0.0},
      {"d16_v16", 1, 4, 48, 0x0F, 3, 2, 0, 0.10, 400, 0.7, 0.7, 40, 18, true, 0, false, false},
      {"d64_v48", 3, 6, 48, 0x2A, 4, 4, 1, 0.10, 50, 0.5, 0.5, 144, 18, false, 0, false, false},
      {"d64_v64_rate", 4, 6, 48, 0x15, 5, 6, 0, 0.05, 10, 0.5, 0.5, 144, 18, true, 0, false, false},
      {"d32_v192", 12, 5, 32, 0x1F, 2, 1, 1, 0.10, 20, 0.6, 0.6, 60, 18, true, 0, false, false},
      {"d128_v48", 3, 7, 32, 0x55, 6, 8, 0, 0.10, 20, 0.6, 0.6, 80, 18, true, 0, false, false},
      {"d16_v48_reset", 3, 4, 64, 0x00, 0, 0, 1, 0.10, 30, 0.6, 0.6, 50, 18, false, 3000, false, false},
      {"d256_v16", 1, 8, 32, 0x00, 8, 0, 1, 0.10, 200, 0.6, 0.6, 100, 18, false, 0, false, false},
      {"d256_v48", 3, 8, 32, 0xAA, 4, 12, 0, 0.10, 30, 0.5, 0.5, 144, 18, false, 0, false, false},
      {"d256_v64_rate", 4, 8, 48, 0x33, 5, 3, 1, 0.05, 10, 0.5, 0.5, 144, 18, true, 0, false, false},
      {"d16_v192_sat", 12, 4, 16, 0x00, 0, 0, 0, 0.10, 20, 0.6, 0.6, 60, 18, false, 0, false, false},
      {"d256_phasor_sat", 1, 8, 16, 0x00, 8, 2, 1, 0.00, 20, 0.6, 0.6, 60, 18, false, 0, true, true},
      {"d64_v48_map_floor", 3, 6, 32, 0x2A, 4, 26, 1, 0.10, 20, 0.6, 0.6, 60, 18, false, 0, false, false},
      {"d16_v192_wide", 12, 4, 16, 0x00, 0, 8, 1, 0.10, 20, 0.6, 0.6, 60, 18, false, 0, false, false},
  };
#else
  std::vector<FrameCase> cases = {
      {"small_d32_v48_abort_reads", 3, 5, 48, 0x0A, 4, 4, 0, 0.10, 30, 0.6, 0.6, 60, 18, false, 0, false, false, 400, 0.0},
      {"small_d64_v64_abort_writes", 4, 6, 48, 0x15, 5, 6, 1, 0.10, 30, 0.5, 0.3, 144, 18, false, 0, false, false, 30000, 0.0},
      {"small_d16_v16_read_errors", 1, 4, 32, 0x0F, 3, 2, 0, 0.10, 100, 0.6, 0.6, 40, 18, false, 0, false, false, 0, 0.05},
      {"small_d16_v16", 1, 4, 32, 0x0F, 3, 2, 0, 0.10, 100, 0.6, 0.6, 40, 18, false, 0, false, false},
      {"small_d64_v64", 4, 6, 48, 0x15, 5, 6, 1, 0.10, 30, 0.5, 0.5, 144, 18, true, 0, false, false},
      {"small_d32_v48", 3, 5, 48, 0x0A, 4, 4, 0, 0.10, 30, 0.6, 0.6, 60, 18, false, 0, false, false},
      {"small_d64_v16", 1, 6, 32, 0x3F, 1, 10, 1, 0.10, 30, 0.7, 0.7, 30, 18, false, 0, false, false},
      {"small_d16_v64_sat", 4, 4, 16, 0x00, 0, 0, 0, 0.10, 20, 0.6, 0.6, 40, 18, false, 0, false, false},
      {"small_d32_v48_map_floor", 3, 5, 32, 0x0A, 4, 26, 0, 0.10, 20, 0.6, 0.6, 40, 18, false, 0, false, false},
      {"small_d16_v64_wide", 4, 4, 16, 0x00, 0, 8, 1, 0.10, 20, 0.6, 0.6, 40, 18, false, 0, false, false},
  };
#endif
  // Case names on the command line run those cases in that order
  std::vector<FrameCase> chosen;
  for (int arg = 1; arg < argc; arg++) {
    if (argv[arg][0] == '+') continue;
    for (const FrameCase &frame : cases) {
      if (std::string(frame.name) == argv[arg]) chosen.push_back(frame);
    }
  }
  const bool whole_list = chosen.empty();
  if (!whole_list) cases = chosen;
  Bench bench;
  return bench.run(cases, whole_list);
}

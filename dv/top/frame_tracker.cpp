// Frame ownership and DRAM checks
#include "frame_tracker.h"

#include <algorithm>

namespace top_tb {

namespace {

using ull = unsigned long long;

int64_t part_at(const uint8_t *bytes) { return static_cast<int16_t>(bytes[0] | bytes[1] << 8); }

uint32_t word_at(const uint8_t *bytes) {
  return uint32_t{bytes[0]} | uint32_t{bytes[1]} << 8 | uint32_t{bytes[2]} << 16 | uint32_t{bytes[3]} << 24;
}

bool same(const hr::Cplx &a, const hr::Cplx &b) { return a.re == b.re && a.im == b.im; }

const char *outcome_name(hr::StampOutcome outcome) {
  switch (outcome) {
    case hr::StampOutcome::kGood: return "good";
    case hr::StampOutcome::kMissing: return "missing";
    case hr::StampOutcome::kLate: return "late at the aligner";
    default: return "not at the aligner";
  }
}

}  // namespace

void FrameTracker::set_regions(uint64_t cube_a, uint64_t cube_b, uint64_t spare) {
  cube_base_[0] = cube_a;
  cube_base_[1] = cube_b;
  spare_base_ = spare;
}

void FrameTracker::add_frame(FramePlan *plan) {
  Run run;
  run.plan = plan;
  runs_.push_back(std::move(run));
}

uint32_t FrameTracker::completed() const {
  uint32_t count = 0;
  for (const Run &run : runs_) count += run.stage == Stage::kDone ? 1 : 0;
  return count;
}

void FrameTracker::frame_started(uint32_t index, uint64_t cycle) {
  Run &run = runs_[index];
  const FramePlan &plan = *run.plan;

  // Take buffer A when it is free, otherwise B
  bool busy[2] = {false, false};
  for (const Run &other : runs_) {
    if (other.buffer >= 0 && other.stage != Stage::kDone && other.stage != Stage::kDropped) busy[other.buffer] = true;
  }
  run.buffer = !busy[0] ? 0 : (!busy[1] ? 1 : -1);
  if (!checker_.check(run.buffer >= 0, "frame %u: frame_start at cycle %llu with both buffers owned", index,
                      static_cast<ull>(cycle))) {
    return;
  }
  run.base = cube_base_[run.buffer];
  run.stage = Stage::kIngest;
  run.start_cycle = cycle;
  run.sequence_base = next_sequence_;
  next_sequence_ += plan.desc.chirps();

  // Size the bookkeeping of the frame
  const uint32_t groups = plan.desc.groups();
  run.row_state.assign(plan.rows(), 0);
  run.rows_expected = 0;
  for (uint32_t row = 0; row < plan.rows(); ++row) run.rows_expected += row_expected(run, row) ? 1 : 0;
  run.captured.assign(size_t{plan.desc.channels()} * plan.desc.doppler() * plan.desc.kept_bins, hr::Cplx{});
  run.output_started.assign(groups, 0);
  run.output_answered.assign(groups, 0);
  run.slot_reads.assign(groups, 0);
  run.raw_state.assign(plan.raw_bytes() / AxiMemory::kBeatBytes, 0);
  run.raw_data.assign(plan.raw_bytes(), 0);
  checker_.progress("frame %u (number %u) started at cycle %llu in buffer %c", index, plan.number,
                    static_cast<ull>(cycle), run.buffer == 0 ? 'A' : 'B');
}

void FrameTracker::drop_in_flight() {
  for (size_t i = 0; i < runs_.size(); ++i) {
    if (runs_[i].stage != Stage::kIngest && runs_[i].stage != Stage::kPost) continue;
    runs_[i].stage = Stage::kDropped;
    checker_.progress("frame %zu dropped", i);
  }
  burst_frame_.clear();
}

FrameTracker::Row FrameTracker::decode_row(const Run &run, uint32_t row) const {
  const hr::Descriptor &desc = run.plan->desc;
  Row result;
  result.group = row / (desc.channels() * desc.doppler());
  result.channel = (row / desc.doppler()) % desc.channels();
  result.doppler = row % desc.doppler();
  return result;
}

bool FrameTracker::row_expected(const Run &run, uint32_t row) const {
  const hr::Descriptor &desc = run.plan->desc;
  const Row where = decode_row(run, row);
  const uint32_t chirp = where.doppler * desc.tx_count + where.channel / 16;
  const uint32_t mmic = (where.channel % 16) / 4;
  return run.plan->good[size_t{chirp} * 4 + mmic] != 0;
}

uint64_t FrameTracker::output_base(const Run &run, uint32_t group) const {
  return group == 0 ? spare_base_ : run.base + (group - 1) * run.plan->slot_bytes();
}

int FrameTracker::output_group(const Run &run, uint64_t address, uint64_t end) const {
  const uint64_t slot = run.plan->slot_bytes();
  if (address >= spare_base_ && end <= spare_base_ + slot) return 0;
  const uint32_t groups = run.plan->desc.groups();
  if (address < run.base || end > run.base + (groups - 1) * slot) return -1;
  const uint64_t first = (address - run.base) / slot;
  if ((end - 1 - run.base) / slot != first) return -1;
  return static_cast<int>(first + 1);
}

int FrameTracker::post_frame() const {
  for (size_t i = 0; i < runs_.size(); ++i) {
    if (runs_[i].stage == Stage::kIngest || runs_[i].stage == Stage::kPost) return static_cast<int>(i);
  }
  return -1;
}

int FrameTracker::ingest_frame_at(uint64_t address, uint64_t end) const {
  for (size_t i = 0; i < runs_.size(); ++i) {
    const Run &run = runs_[i];
    if (run.stage != Stage::kIngest) continue;
    if (address >= run.base && end <= run.base + run.plan->buffer_bytes()) return static_cast<int>(i);
  }
  return -1;
}

int FrameTracker::raw_frame_at(uint64_t address, uint64_t end) const {
  // Two frames in flight can share a capture region, and the older one takes its writes first
  int found = -1;
  for (size_t i = 0; i < runs_.size(); ++i) {
    const Run &run = runs_[i];
    if (run.stage != Stage::kIngest && run.stage != Stage::kPost) continue;
    const uint64_t base = run.plan->desc.raw_address;
    if (run.plan->desc.raw_count == 0 || address < base || end > base + run.plan->raw_bytes()) continue;
    const auto first = run.raw_state.begin() + static_cast<long>((address - base) / AxiMemory::kBeatBytes);
    const auto last = run.raw_state.begin() + static_cast<long>((end - base) / AxiMemory::kBeatBytes);
    if (std::all_of(first, last, [](uint8_t state) { return state == 0; })) return static_cast<int>(i);
    if (found < 0) found = static_cast<int>(i);
  }
  return found;
}

uint32_t FrameTracker::raw_incomplete(const Run &run) const {
  const uint64_t beats = run.plan->raw_chirp_bytes() / AxiMemory::kBeatBytes;
  uint32_t mask = 0;
  for (uint32_t i = 0; i < run.plan->desc.raw_count; ++i) {
    const auto first = run.raw_state.begin() + static_cast<long>(i * beats);
    if (!std::all_of(first, first + static_cast<long>(beats), [](uint8_t state) { return state == 2; })) {
      mask |= 1u << i;
    }
  }
  return mask;
}

void FrameTracker::enter_post(uint32_t index, uint64_t cycle) {
  Run &run = runs_[index];
  if (run.stage == Stage::kPost) return;
  for (size_t i = 0; i < runs_.size(); ++i) {
    checker_.check(i == index || runs_[i].stage != Stage::kPost, "frame %u: post traffic while frame %zu is in post",
                   index, i);
  }

  // Decide every fragment by the stamps, then the buffer passes to post only once every row write has its response
  settle_outcomes(index);
  checker_.check(run.rows_answered == run.rows_expected,
                 "frame %u: post stage began at cycle %llu with %u of %u row writes answered", index,
                 static_cast<ull>(cycle), run.rows_answered, run.rows_expected);
  run.stage = Stage::kPost;
  checker_.progress("frame %u: post stage began at cycle %llu", index, static_cast<ull>(cycle));
}

std::vector<hr::PortFragment> FrameTracker::port_fragments(std::vector<FragmentSource> *sources) const {
  std::vector<hr::PortFragment> fragments;
  for (uint32_t port = 0; port < 4; ++port) {
    if (ports_[port] == nullptr) continue;
    for (const FragmentRecord &record : ports_[port]->records()) {
      if (!record.header_seen) continue;

      // The latest frame started before the header that carries its number
      int index = -1;
      for (size_t i = 0; i < runs_.size(); ++i) {
        const Run &run = runs_[i];
        if (run.stage == Stage::kWaiting || run.stage == Stage::kDropped) continue;
        if (run.plan->number != record.frame_number || run.start_cycle > record.header_cycle) continue;
        index = static_cast<int>(i);
      }
      if (index < 0) continue;
      const Run &run = runs_[index];
      if (record.chirp >= run.plan->desc.chirps()) continue;

      const bool bad_header = header_fault(record.fault);
      const bool bad_payload = record.fault == Fault::kCrc || length_fault(record.fault);
      hr::PortFragment fragment;
      fragment.sequence = run.sequence_base + record.chirp;
      fragment.mmic = port;
      fragment.header_stamp = record.header_cycle;
      fragment.trailer_stamp = record.trailer_seen ? record.trailer_cycle : ~uint64_t{0} >> 1;
      fragment.header_good = record.copy == 0 && !bad_header;
      fragment.intact = record.copy == 0 && record.trailer_seen && !bad_payload;
      fragment.timeout = run.plan->desc.chirp_timeout;
      fragments.push_back(fragment);
      if (sources != nullptr) sources->push_back({static_cast<uint32_t>(index), record.chirp, record.fault});
    }
  }
  return fragments;
}

uint32_t FrameTracker::rows_written(const Run &run, uint32_t chirp, uint32_t mmic) const {
  const hr::Descriptor &desc = run.plan->desc;
  const uint32_t doppler = chirp / desc.tx_count;
  uint32_t written = 0;
  for (uint32_t group = 0; group < desc.groups(); ++group) {
    for (uint32_t rx = 4 * mmic; rx < 4 * mmic + 4; ++rx) {
      const uint32_t channel = 16 * (chirp % desc.tx_count) + rx;
      const uint32_t row = (group * desc.channels() + channel) * desc.doppler() + doppler;
      written += run.row_state[row] != 0 ? 1 : 0;
    }
  }
  return written;
}

bool FrameTracker::late_at_aligner() const {
  std::vector<FragmentSource> sources;
  const std::vector<hr::FragmentOutcome> outcomes = hr::cutoff_outcomes(port_fragments(&sources));
  for (size_t i = 0; i < outcomes.size(); ++i) {
    const Stage stage = runs_[sources[i].run].stage;
    if (outcomes[i].outcome == hr::StampOutcome::kLate && (stage == Stage::kIngest || stage == Stage::kPost)) {
      return true;
    }
  }
  return false;
}

void FrameTracker::settle_outcomes(uint32_t index) {
  Run &run = runs_[index];
  FramePlan &plan = *run.plan;
  const std::vector<uint8_t> planned = plan.good;

  // Take the outcome of every fragment of the frame from the cutoff of its chirp
  std::vector<FragmentSource> sources;
  const std::vector<hr::PortFragment> fragments = port_fragments(&sources);
  const std::vector<hr::FragmentOutcome> outcomes = hr::cutoff_outcomes(fragments);
  plan.outcome.assign(plan.good.size(), 0);
  plan.cutoff.assign(plan.good.size(), 0);
  plan.by_later.assign(plan.good.size(), 0);
  plan.aligner_late = {};
  plan.joined = {};
  for (size_t i = 0; i < outcomes.size(); ++i) {
    const hr::FragmentOutcome &result = outcomes[i];
    if (sources[i].run != index || result.outcome == hr::StampOutcome::kNone) continue;
    const uint32_t chirp = sources[i].chirp;
    const uint32_t mmic = fragments[i].mmic;
    const size_t bit = size_t{chirp} * 4 + mmic;
    plan.outcome[bit] = static_cast<uint8_t>(result.outcome);
    plan.cutoff[bit] = result.cutoff;
    plan.by_later[bit] = result.later_header != 0 && result.later_header < result.deadline ? 1 : 0;
    plan.good[bit] = result.outcome == hr::StampOutcome::kGood ? 1 : 0;
    if (result.outcome == hr::StampOutcome::kLate) {
      ++plan.aligner_late[mmic];
      plan.ingress_error = true;
    } else {
      ++plan.joined[mmic];
    }

    // Name each fragment that the stamps decide against the fault it was sent with
    const bool timing_fault = sources[i].fault == Fault::kLate || sources[i].fault == Fault::kDeadline;
    if (!timing_fault && plan.good[bit] == planned[bit] && result.outcome != hr::StampOutcome::kLate) continue;
    const bool later = result.later_header != 0 && result.later_header < result.deadline;
    checker_.progress("frame %u: chirp %u MMIC %u (%s, header at cycle %llu, trailer at cycle %llu) is %s, cutoff "
                      "at cycle %llu by %s",
                      index, chirp, mmic, fault_name(sources[i].fault), static_cast<ull>(fragments[i].header_stamp),
                      static_cast<ull>(fragments[i].trailer_stamp), outcome_name(result.outcome),
                      static_cast<ull>(result.cutoff), later ? "a header of a later chirp" : "the deadline");
  }

  // Name every fragment that the stamps decide good but that has no row written
  const uint32_t chirps = plan.desc.chirps();
  for (uint32_t chirp = 0; chirp < chirps; ++chirp) {
    for (uint32_t mmic = 0; mmic < 4; ++mmic) {
      const size_t bit = size_t{chirp} * 4 + mmic;
      if (!plan.good[bit] || rows_written(run, chirp, mmic) != 0) continue;
      checker_.progress("frame %u: chirp %u MMIC %u is good by its stamps but has no row written", index, chirp,
                        mmic);
    }
  }
  if (plan.good == planned) return;

  // Predict the frame again with the map that the stamps give
  plan.predict_chain();
  run.rows_expected = 0;
  for (uint32_t row = 0; row < plan.rows(); ++row) run.rows_expected += row_expected(run, row) ? 1 : 0;
  checker_.progress("frame %u: model run again with %u missing fragments", index, plan.missing);
}

bool FrameTracker::is_header(const Run &run, const Burst &burst) const {
  const uint64_t list = run.plan->desc.list_address;
  return burst.address <= list && burst.end() > list;
}

void FrameTracker::write_issued(const Burst &burst, uint64_t cycle) {
  const uint64_t end = burst.end();
  switch (burst.id) {
    case kIdCubeWriter: {
      const int index = ingest_frame_at(burst.address, end);
      if (!checker_.check(index >= 0, "cycle %llu: cube write at 0x%llx outside the buffer of every frame in ingest",
                          static_cast<ull>(cycle), static_cast<ull>(burst.address))) {
        return;
      }
      Run &run = runs_[index];
      burst_frame_[burst.serial] = index;
      const uint64_t offset = burst.address - run.base;
      if (!checker_.check(burst.beats == 2 && offset % 64 == 0,
                          "cycle %llu: cube write at 0x%llx is %u beats, not one aligned row",
                          static_cast<ull>(cycle), static_cast<ull>(burst.address), burst.beats)) {
        return;
      }
      const uint32_t row = static_cast<uint32_t>(offset / 64);
      const Row where = decode_row(run, row);
      checker_.check(row_expected(run, row),
                     "frame %d: row of group %u channel %u Doppler %u written, but its fragment is missing", index,
                     where.group, where.channel, where.doppler);
      checker_.check(run.row_state[row] == 0, "frame %d: row of group %u channel %u Doppler %u written twice", index,
                     where.group, where.channel, where.doppler);
      run.row_state[row] = 1;
      return;
    }

    case kIdRaw: {
      const int index = raw_frame_at(burst.address, end);
      if (!checker_.check(index >= 0,
                          "cycle %llu: raw write at 0x%llx, %u beats, outside the capture region of every frame in "
                          "flight",
                          static_cast<ull>(cycle), static_cast<ull>(burst.address), burst.beats)) {
        return;
      }
      Run &run = runs_[index];
      burst_frame_[burst.serial] = index;
      ++run.raw_pending;
      const uint64_t offset = burst.address - run.plan->desc.raw_address;
      const uint64_t mmic_bytes = run.plan->raw_chirp_bytes() / 4;
      checker_.check(burst.beats == kRawBurstBeats && offset % (kRawBurstBeats * AxiMemory::kBeatBytes) == 0 &&
                         offset / mmic_bytes == (offset + burst.beats * AxiMemory::kBeatBytes - 1) / mmic_bytes,
                     "frame %d: raw write at 0x%llx of %u beats is not one aligned burst of %u beats of one MMIC",
                     index, static_cast<ull>(burst.address), burst.beats, kRawBurstBeats);
      const uint64_t first = offset / AxiMemory::kBeatBytes;
      for (uint32_t beat = 0; beat < burst.beats; ++beat) {
        uint8_t &state = run.raw_state[first + beat];
        checker_.check(state == 0, "frame %d: raw beat at 0x%llx written twice", index,
                       static_cast<ull>(burst.address + uint64_t{beat} * AxiMemory::kBeatBytes));
        state = 1;
      }

      // Count the beats that compete with another frame's post stage
      const bool other_post = std::any_of(runs_.begin(), runs_.end(), [&](const Run &other) {
        return &other != &run && other.stage == Stage::kPost;
      });
      if (other_post) run.raw_beats_during_post += burst.beats;
      return;
    }

    case kIdDoppler: {
      const int index = post_frame();
      if (!checker_.check(index >= 0, "cycle %llu: Doppler write at 0x%llx with no frame in post",
                          static_cast<ull>(cycle), static_cast<ull>(burst.address))) {
        return;
      }
      enter_post(index, cycle);
      Run &run = runs_[index];
      burst_frame_[burst.serial] = index;
      ++run.post_writes_pending;
      const int group = output_group(run, burst.address, end);
      if (!checker_.check(group >= 0, "frame %d: Doppler write at 0x%llx, %u beats, outside slot g-1 and the spare",
                          index, static_cast<ull>(burst.address), burst.beats)) {
        return;
      }

      // Every read of slot g-1 must have its data before group g writes into it
      if (group > 0) {
        checker_.check(run.slot_reads[group - 1] == 0,
                       "frame %d: output of group %d issued at cycle %llu with %u reads of slot %d outstanding",
                       index, group, static_cast<ull>(cycle), run.slot_reads[group - 1], group - 1);
      }
      run.output_started[group] = 1;
      return;
    }

    case kIdReport: {
      const int index = post_frame();
      if (!checker_.check(index >= 0, "cycle %llu: list write at 0x%llx with no frame in post",
                          static_cast<ull>(cycle), static_cast<ull>(burst.address))) {
        return;
      }
      enter_post(index, cycle);
      Run &run = runs_[index];
      const FramePlan &plan = *run.plan;
      const uint64_t list = plan.desc.list_address;
      burst_frame_[burst.serial] = index;
      checker_.check(burst.address >= list && end <= list + plan.list_bytes(),
                     "frame %d: list write at 0x%llx, %u beats, outside the list region 0x%llx to 0x%llx", index,
                     static_cast<ull>(burst.address), burst.beats, static_cast<ull>(list),
                     static_cast<ull>(list + plan.list_bytes()));

      // Records beyond those written must not be touched
      const uint64_t record_beats = (plan.report.records.size() + 1) / 2;
      const uint64_t used_end = list + 64 + 32 * record_beats;
      const uint64_t records_end = list + plan.stats_offset();
      checker_.check(end <= used_end || burst.address >= records_end,
                     "frame %d: list write at 0x%llx, %u beats, reaches past the %zu records written", index,
                     static_cast<ull>(burst.address), burst.beats, plan.report.records.size());

      // The header goes last, after every other write of the frame has its response
      if (is_header(run, burst)) {
        checker_.check(burst.address == list && burst.beats == 2, "frame %d: header burst at 0x%llx of %u beats",
                       index, static_cast<ull>(burst.address), burst.beats);
        checker_.check(run.post_writes_pending == 0,
                       "frame %d: header issued at cycle %llu with %u Doppler or list writes unanswered", index,
                       static_cast<ull>(cycle), run.post_writes_pending);
        uint32_t short_groups = 0;
        for (uint32_t answered : run.output_answered) {
          short_groups += answered == plan.slot_bytes() / AxiMemory::kBeatBytes ? 0 : 1;
        }
        checker_.check(short_groups == 0, "frame %d: header issued at cycle %llu with %u groups of output incomplete",
                       index, static_cast<ull>(cycle), short_groups);
        checker_.check(run.raw_pending == 0, "frame %d: header issued at cycle %llu with %u raw writes unanswered",
                       index, static_cast<ull>(cycle), run.raw_pending);
        checker_.check(!run.header_issued, "frame %d: header written twice", index);
        run.header_issued = true;
      }
      ++run.post_writes_pending;
      return;
    }

    default:
      checker_.check(false, "cycle %llu: write with ID %u at 0x%llx, a requester that must not write here",
                     static_cast<ull>(cycle), burst.id, static_cast<ull>(burst.address));
  }
}

void FrameTracker::write_completed(const Burst &burst, uint64_t cycle) {
  const auto found = burst_frame_.find(burst.serial);
  if (found == burst_frame_.end()) return;
  const int index = found->second;
  burst_frame_.erase(found);
  Run &run = runs_[index];
  const FramePlan &plan = *run.plan;

  // An error on the header's own response raises MEM_ERROR but cannot appear in the header
  if (burst.response != 0 && burst.id == kIdReport && is_header(run, burst)) {
    run.header_error = true;
  } else if (burst.response != 0) {
    run.memory_error = true;
  }
  if (burst.response != 0 && burst.id < run.errors_by_id.size()) ++run.errors_by_id[burst.id];

  switch (burst.id) {
    case kIdCubeWriter: {
      // Keep the row as it lands, because the output overwrites most slots later
      const uint32_t row = static_cast<uint32_t>((burst.address - run.base) / 64);
      const Row where = decode_row(run, row);
      if (run.row_state[row] == 1) ++run.rows_answered;
      run.row_state[row] = 2;
      for (uint32_t bin = 0; bin < 16; ++bin) {
        const uint8_t *bytes = burst.data.data() + 4 * bin;
        hr::Cplx &value = run.captured[(size_t{where.channel} * plan.desc.doppler() + where.doppler) *
                                           plan.desc.kept_bins +
                                       16 * where.group + bin];
        value.re = part_at(bytes);
        value.im = part_at(bytes + 2);
      }
      return;
    }

    case kIdRaw: {
      --run.raw_pending;
      const uint64_t offset = burst.address - plan.desc.raw_address;
      std::copy(burst.data.begin(), burst.data.end(), run.raw_data.begin() + static_cast<long>(offset));
      for (uint32_t beat = 0; beat < burst.beats; ++beat) run.raw_state[offset / AxiMemory::kBeatBytes + beat] = 2;
      return;
    }

    case kIdDoppler: {
      --run.post_writes_pending;
      const int group = output_group(run, burst.address, burst.end());
      if (group < 0) return;
      for (uint32_t beat = 0; beat < burst.beats; ++beat) {
        if (run.output_beats.insert(burst.address + 32 * beat).second) ++run.output_answered[group];
      }
      return;
    }

    case kIdReport: {
      --run.post_writes_pending;
      if (!is_header(run, burst)) {
        const uint64_t list = plan.desc.list_address;
        if (burst.address < list + plan.stats_offset()) run.last_record_cycle = cycle;
        return;
      }
      run.header_cycle = cycle;
      checker_.progress("frame %d: header answered at cycle %llu", index, static_cast<ull>(cycle));
      compare(index, cycle);
      run.stage = Stage::kDone;
      return;
    }

    default:
      return;
  }
}

void FrameTracker::read_issued(const Burst &burst, uint64_t cycle) {
  if (!checker_.check(burst.id == kIdDoppler || burst.id == kIdAngle,
                      "cycle %llu: read with ID %u at 0x%llx, a requester that must not read", static_cast<ull>(cycle),
                      burst.id, static_cast<ull>(burst.address))) {
    return;
  }
  const int index = post_frame();
  if (!checker_.check(index >= 0, "cycle %llu: read with ID %u at 0x%llx with no frame in post",
                      static_cast<ull>(cycle), burst.id, static_cast<ull>(burst.address))) {
    return;
  }
  enter_post(index, cycle);
  const uint64_t end = burst.end();

  switch (burst.id) {
    case kIdDoppler: {
      Run &run = runs_[index];
      const FramePlan &plan = *run.plan;
      burst_frame_[burst.serial] = index;
      if (!checker_.check(burst.address >= run.base && end <= run.base + plan.buffer_bytes(),
                          "frame %d: Doppler read at 0x%llx, %u beats, outside its buffer", index,
                          static_cast<ull>(burst.address), burst.beats)) {
        return;
      }
      checker_.check(burst.beats <= 64, "frame %d: Doppler read at 0x%llx of %u beats, more than 64", index,
                     static_cast<ull>(burst.address), burst.beats);
      checker_.check(!run.doppler_read_seen || burst.address > run.last_doppler_read,
                     "frame %d: Doppler read at 0x%llx after one at 0x%llx, not in ascending order", index,
                     static_cast<ull>(burst.address), static_cast<ull>(run.last_doppler_read));
      run.doppler_read_seen = true;
      run.last_doppler_read = burst.address;

      // Check every row that the burst touches
      const uint32_t first = static_cast<uint32_t>((burst.address - run.base) / 64);
      const uint32_t last = static_cast<uint32_t>((end - 1 - run.base) / 64);
      int counted_group = -1;
      for (uint32_t row = first; row <= last; ++row) {
        const Row where = decode_row(run, row);
        if (where.group + 1 < plan.desc.groups()) {
          checker_.check(!run.output_started[where.group + 1],
                         "frame %d: read of slot %u at cycle %llu after group %u began writing into it", index,
                         where.group, static_cast<ull>(cycle), where.group + 1);
        }
        checker_.check(run.row_state[row] != 1,
                       "frame %d: read of row (group %u, channel %u, Doppler %u) before its write response", index,
                       where.group, where.channel, where.doppler);
        if (static_cast<int>(where.group) != counted_group) {
          ++run.slot_reads[where.group];
          counted_group = static_cast<int>(where.group);
        }
      }
      return;
    }

    case kIdAngle: {
      Run &run = runs_[index];
      const FramePlan &plan = *run.plan;
      burst_frame_[burst.serial] = index;
      const int group = output_group(run, burst.address, end);
      if (!checker_.check(group >= 0, "frame %d: gather at 0x%llx, %u beats, outside the Doppler output", index,
                          static_cast<ull>(burst.address), burst.beats)) {
        return;
      }
      checker_.check(run.output_answered[group] == plan.slot_bytes() / AxiMemory::kBeatBytes,
                     "frame %d: gather of group %d at cycle %llu with %u of %llu output beats answered", index, group,
                     static_cast<ull>(cycle), run.output_answered[group],
                     static_cast<ull>(plan.slot_bytes() / AxiMemory::kBeatBytes));

      // A gather stays inside the cell of a detection that CFAR forwards
      const uint64_t cell_bytes = uint64_t{plan.desc.channels()} * 4;
      const uint64_t offset = burst.address - output_base(run, group);
      const uint64_t cell = offset / cell_bytes;
      const uint32_t range_bin = 16 * group + static_cast<uint32_t>(cell / plan.desc.doppler());
      const uint32_t doppler_bin = static_cast<uint32_t>(cell % plan.desc.doppler());
      const bool forwarded = std::any_of(plan.forwarded.begin(), plan.forwarded.end(), [&](const hr::Detection &det) {
        return det.range_bin == range_bin && det.doppler_bin == doppler_bin;
      });
      checker_.check((end - 1 - output_base(run, group)) / cell_bytes == cell && forwarded,
                     "frame %d: gather at 0x%llx, %u beats, is not within the cell of a forwarded detection "
                     "(range bin %u, Doppler bin %u)",
                     index, static_cast<ull>(burst.address), burst.beats, range_bin, doppler_bin);
      auto &gathered = run.gathers[{static_cast<uint32_t>(group), cell}];
      gathered.first += burst.beats;
      ++gathered.second;
      return;
    }
  }
}

void FrameTracker::read_completed(const Burst &burst, uint64_t cycle) {
  (void)cycle;
  const auto found = burst_frame_.find(burst.serial);
  if (found == burst_frame_.end()) return;
  Run &run = runs_[found->second];
  burst_frame_.erase(found);
  if (burst.response != 0) run.memory_error = true;
  if (burst.response != 0 && burst.id < run.errors_by_id.size()) ++run.errors_by_id[burst.id];
  if (burst.id != kIdDoppler) return;

  // Release the slots that the burst touched
  const uint32_t first = static_cast<uint32_t>((burst.address - run.base) / 64);
  const uint32_t last = static_cast<uint32_t>((burst.end() - 1 - run.base) / 64);
  int counted_group = -1;
  for (uint32_t row = first; row <= last; ++row) {
    const uint32_t group = decode_row(run, row).group;
    if (static_cast<int>(group) != counted_group) {
      --run.slot_reads[group];
      counted_group = static_cast<int>(group);
    }
  }
}

void FrameTracker::compare(uint32_t index, uint64_t cycle) {
  checker_.progress("frame %u: comparing cube, Doppler output and list with the model at cycle %llu", index,
                    static_cast<ull>(cycle));
  const uint64_t errors = checker_.errors();
  compare_cube(index);
  compare_doppler(index);
  if (runs_[index].plan->desc.raw_count > 0) compare_raw(index);
  compare_list(index);
  check_gathers(index);
  checker_.progress("frame %u: %llu mismatches", index, static_cast<ull>(checker_.errors() - errors));
}

void FrameTracker::compare_cube(uint32_t index) {
  const Run &run = runs_[index];
  const FramePlan &plan = *run.plan;
  const hr::Descriptor &desc = plan.desc;
  const uint32_t groups = desc.groups();

  checker_.check(run.rows_answered == run.rows_expected, "frame %u: %u of %u cube rows written", index,
                 run.rows_answered, run.rows_expected);

  // Rows as they landed, every row of every slot
  std::vector<uint8_t> bytes(64);
  for (uint32_t row = 0; row < plan.rows(); ++row) {
    const Row where = decode_row(run, row);
    uint32_t wrong = 0;
    uint32_t first_bin = 0;
    for (uint32_t bin = 0; bin < 16; ++bin) {
      const uint32_t kept = 16 * where.group + bin;
      const hr::Cplx &got =
          run.captured[(size_t{where.channel} * desc.doppler() + where.doppler) * desc.kept_bins + kept];
      if (!same(got, plan.cube.at(where.channel, where.doppler, kept)) && wrong++ == 0) first_bin = bin;
    }
    const hr::Cplx &got = run.captured[(size_t{where.channel} * desc.doppler() + where.doppler) * desc.kept_bins +
                                       16 * where.group + first_bin];
    const hr::Cplx &want = plan.cube.at(where.channel, where.doppler, 16 * where.group + first_bin);
    checker_.check(wrong == 0,
                   "frame %u: cube row (group %u, channel %u, Doppler %u): %u bins differ, bin %u is (%lld, %lld), "
                   "model (%lld, %lld)",
                   index, where.group, where.channel, where.doppler, wrong, first_bin, static_cast<long long>(got.re),
                   static_cast<long long>(got.im), static_cast<long long>(want.re), static_cast<long long>(want.im));
  }

  // The last slot keeps its rows in DRAM
  const uint32_t last_first_row = (groups - 1) * desc.channels() * desc.doppler();
  for (uint32_t row = last_first_row; row < plan.rows(); ++row) {
    if (!row_expected(run, row)) continue;
    const Row where = decode_row(run, row);
    memory_.read(run.base + uint64_t{row} * 64, bytes.data(), 64);
    uint32_t wrong = 0;
    for (uint32_t bin = 0; bin < 16; ++bin) {
      const hr::Cplx got{part_at(&bytes[4 * bin]), part_at(&bytes[4 * bin + 2])};
      if (!same(got, plan.cube.at(where.channel, where.doppler, 16 * where.group + bin))) ++wrong;
    }
    checker_.check(wrong == 0, "frame %u: last slot row (channel %u, Doppler %u) in DRAM: %u bins differ", index,
                   where.channel, where.doppler, wrong);
  }
}

void FrameTracker::compare_doppler(uint32_t index) {
  const Run &run = runs_[index];
  const FramePlan &plan = *run.plan;
  const hr::Descriptor &desc = plan.desc;
  const uint32_t channels = desc.channels();
  const uint32_t length = desc.doppler();

  // Cell by cell: V channel values at slot + ((b D + k) V + v) * 4
  std::vector<uint8_t> slot(plan.slot_bytes());
  for (uint32_t group = 0; group < desc.groups(); ++group) {
    memory_.read(output_base(run, group), slot.data(), slot.size());
    for (uint32_t bin = 0; bin < 16; ++bin) {
      for (uint32_t k = 0; k < length; ++k) {
        uint32_t wrong = 0;
        uint32_t first_channel = 0;
        for (uint32_t v = 0; v < channels; ++v) {
          const uint8_t *bytes = &slot[((size_t{bin} * length + k) * channels + v) * 4];
          const hr::Cplx got{part_at(bytes), part_at(bytes + 2)};
          if (!same(got, plan.doppler.at(v, 16 * group + bin, k)) && wrong++ == 0) first_channel = v;
        }
        const uint8_t *bytes = &slot[((size_t{bin} * length + k) * channels + first_channel) * 4];
        const hr::Cplx &want = plan.doppler.at(first_channel, 16 * group + bin, k);
        checker_.check(wrong == 0,
                       "frame %u: Doppler output of range bin %u, Doppler bin %u: %u channels differ, channel %u is "
                       "(%lld, %lld), model (%lld, %lld)",
                       index, 16 * group + bin, k, wrong, first_channel, static_cast<long long>(part_at(bytes)),
                       static_cast<long long>(part_at(bytes + 2)), static_cast<long long>(want.re),
                       static_cast<long long>(want.im));
      }
    }
  }
}

void FrameTracker::compare_list(uint32_t index) {
  const Run &run = runs_[index];
  const FramePlan &plan = *run.plan;
  const uint64_t list = plan.desc.list_address;
  std::vector<uint8_t> bytes(plan.list_bytes());
  memory_.read(list, bytes.data(), bytes.size());

  // Header words
  const std::array<uint32_t, 16> header = plan.expected_header(run.memory_error);
  for (uint32_t word = 0; word < 16; ++word) {
    const uint32_t got = word_at(&bytes[4 * word]);
    checker_.check(got == header[word], "frame %u: header word %u is 0x%08x, model 0x%08x", index, word, got,
                   header[word]);
  }

  // Records, and the zero upper half of an odd last beat
  const auto &records = plan.report.records;
  for (size_t i = 0; i < records.size(); ++i) {
    uint8_t want[16];
    hr::pack_record(records[i], want);
    const uint8_t *got = &bytes[64 + 16 * i];
    checker_.check(std::equal(want, want + 16, got),
                   "frame %u: record %zu is (range %u, Doppler %u, az %d, el %d, snr %u, flags %u, power %u), model "
                   "(range %u, Doppler %u, az %d, el %d, snr %u, flags %u, power %u)",
                   index, i, got[0] | got[1] << 8, got[2] | got[3] << 8, static_cast<int16_t>(got[4] | got[5] << 8),
                   static_cast<int16_t>(got[6] | got[7] << 8), got[8] | got[9] << 8, got[10] | got[11] << 8,
                   word_at(got + 12), records[i].range_bin, records[i].doppler_bin, records[i].azimuth,
                   records[i].elevation, records[i].snr, records[i].flags, records[i].magnitude);
  }
  if (records.size() % 2 == 1) {
    const uint8_t *pad = &bytes[64 + 16 * records.size()];
    checker_.check(std::all_of(pad, pad + 16, [](uint8_t b) { return b == 0; }),
                   "frame %u: upper half of the last record beat is not zero", index);
  }

  // Fragment map, bit 4 c + m
  const uint32_t bits = static_cast<uint32_t>(plan.map_bytes() * 8);
  uint32_t wrong = 0;
  uint32_t first_bit = 0;
  for (uint32_t bit = 0; bit < bits; ++bit) {
    const bool want = bit < plan.good.size() && plan.good[bit];
    const bool got = (bytes[plan.map_offset() + bit / 8] >> (bit % 8)) & 1;
    if (want != got && wrong++ == 0) first_bit = bit;
  }
  checker_.check(wrong == 0, "frame %u: fragment map has %u wrong bits, first bit %u (chirp %u, MMIC %u)", index,
                 wrong, first_bit, first_bit / 4, first_bit % 4);
}

}  // namespace top_tb

namespace top_tb {

void FrameTracker::compare_raw(uint32_t index) {
  Run &run = runs_[index];
  FramePlan &plan = *run.plan;
  const uint32_t samples = plan.desc.samples();
  const uint32_t row_beats = samples * 4 / AxiMemory::kBeatBytes;
  plan.raw_incomplete = raw_incomplete(run);

  for (uint32_t i = 0; i < plan.desc.raw_count; ++i) {
    const uint32_t chirp = plan.desc.raw_first + i;
    const bool complete = !(plan.raw_incomplete >> i & 1);
    uint32_t written = 0;

    // Each lane writes the rows it reads out in RX order, and the zero rows only after it has passed the chirp
    for (uint32_t lane = 0; lane < 2; ++lane) {
      std::vector<uint32_t> read_rows;
      std::vector<uint32_t> zero_rows;
      for (uint32_t rx = 8 * lane; rx < 8 * lane + 8; ++rx) {
        (plan.good[size_t{chirp} * 4 + rx / 4] ? read_rows : zero_rows).push_back(rx);
      }
      auto beat_state = [&](uint32_t rx, uint32_t beat) { return run.raw_state[(i * 16 + rx) * row_beats + beat]; };
      uint32_t prefix = 0;
      uint32_t beyond = 0;
      bool gap = false;
      for (uint32_t rx : read_rows) {
        for (uint32_t beat = 0; beat < row_beats; ++beat) {
          const uint8_t state = beat_state(rx, beat);
          if (!gap && state == 2) {
            ++prefix;
          } else {
            gap = true;
            beyond += state != 0 ? 1 : 0;
          }
        }
      }
      uint32_t zero_written = 0;
      for (uint32_t rx : zero_rows) {
        for (uint32_t beat = 0; beat < row_beats; ++beat) zero_written += beat_state(rx, beat) != 0 ? 1 : 0;
      }
      checker_.check(beyond == 0, "frame %u: capture %u lane %u has %u beats written past its first gap after %u beats",
                     index, i, lane, beyond, prefix);
      checker_.check(zero_written == 0 || !gap,
                     "frame %u: capture %u lane %u wrote %u zero-row beats before finishing its %zu read rows",
                     index, i, lane, zero_written, read_rows.size());
      written += prefix + zero_written;
    }

    // Every answered sample as sent, zero for a missing fragment
    uint32_t wrong = 0;
    size_t first_wrong = 0;
    for (size_t at = size_t{i} * 16 * samples; at < size_t{i + 1} * 16 * samples; ++at) {
      if (run.raw_state[at * 4 / AxiMemory::kBeatBytes] != 2) continue;
      const uint8_t *bytes = &run.raw_data[at * 4];
      const hr::Cplx got{part_at(bytes), part_at(bytes + 2)};
      if (!same(got, plan.raw_expected[at]) && wrong++ == 0) first_wrong = at;
    }
    const uint32_t rx = static_cast<uint32_t>(first_wrong / samples % 16);
    checker_.check(wrong == 0,
                   "frame %u: capture %u (chirp %u): %u samples differ, RX %u sample %zu is (%lld, %lld), sent (%lld, "
                   "%lld)",
                   index, i, chirp, wrong, rx, first_wrong % samples,
                   static_cast<long long>(part_at(&run.raw_data[first_wrong * 4])),
                   static_cast<long long>(part_at(&run.raw_data[first_wrong * 4 + 2])),
                   static_cast<long long>(plan.raw_expected[first_wrong].re),
                   static_cast<long long>(plan.raw_expected[first_wrong].im));
    checker_.progress("frame %u: capture %u (chirp %u) %s, %u of %u beats written", index, i, chirp,
                      complete ? "complete" : "incomplete", written, 16 * row_beats);
  }
}

}  // namespace top_tb

namespace top_tb {

void FrameTracker::check_gathers(uint32_t index) {
  // Every forwarded detection reads its V channel values once, in one burst or in two split at a 4 KB boundary
  const Run &run = runs_[index];
  const FramePlan &plan = *run.plan;
  const uint64_t cell_bytes = uint64_t{plan.desc.channels()} * 4;
  uint32_t wrong = 0;
  for (const hr::Detection &det : plan.forwarded) {
    const uint32_t group = det.range_bin / 16;
    const uint64_t cell = uint64_t{det.range_bin % 16} * plan.desc.doppler() + det.doppler_bin;
    const uint64_t first = output_base(run, group) + cell * cell_bytes;
    const uint32_t bursts = first / 4096 == (first + cell_bytes - 1) / 4096 ? 1 : 2;
    const auto found = run.gathers.find({group, cell});
    const uint32_t beats_got = found == run.gathers.end() ? 0 : found->second.first;
    const uint32_t bursts_got = found == run.gathers.end() ? 0 : found->second.second;
    if (beats_got == cell_bytes / AxiMemory::kBeatBytes && bursts_got == bursts) continue;
    if (wrong++ < 4) {
      checker_.progress("frame %u: detection (range bin %u, Doppler bin %u) gathered in %u beats and %u bursts, "
                        "expected %llu beats in %u",
                        index, det.range_bin, det.doppler_bin, beats_got, bursts_got,
                        static_cast<ull>(cell_bytes / AxiMemory::kBeatBytes), bursts);
    }
  }
  checker_.check(wrong == 0, "frame %u: %u of %zu forwarded detections gathered other than once in whole", index,
                 wrong, plan.forwarded.size());
}

}  // namespace top_tb

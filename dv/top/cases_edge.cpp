// One-beat fragments, list-overflow counts and a stray read beat
#include <string>
#include <vector>

#include "control_runner.h"
#include "test_case.h"
#include "top_bench.h"

namespace top_tb {

namespace {

using ull = unsigned long long;

constexpr uint64_t kFrameLimit = 200'000;
constexpr uint32_t kRespOkay = 0;

hr::Limits reduced_limits() {
  hr::Limits limits;
  limits.range_len_max = 256;
  limits.kept_bins_max = 128;
  limits.doppler_len_max = 64;
  limits.tx_max = 4;
  limits.azimuth_len_max = 64;
  limits.map_cells_max = 8192;
  limits.list_records_max = 1024;
  return limits;
}

// N = K = 16, T = 1, D = 16, A = 16
FrameSpec tiny_frame(uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 4, 16, tx_slots(1), 4, 4, index);
  frame.trigger_period = 400;
  return frame;
}

const FragmentRecord *find_record(ControlRunner &runner, uint32_t port, uint32_t frame_number, uint32_t chirp) {
  for (const FragmentRecord &record : runner.bench().mmic(port).records()) {
    if (record.frame_number == frame_number && record.chirp == chirp && record.copy == 0) return &record;
  }
  return nullptr;
}

bool map_bit(ControlRunner &runner, uint32_t index, uint32_t chirp, uint32_t mmic) {
  const FramePlan &plan = runner.plan(index);
  const uint32_t bit = 4 * chirp + mmic;
  uint8_t byte = 0;
  runner.bench().memory().read(plan.desc.list_address + plan.map_offset() + bit / 8, &byte, 1);
  return (byte >> (bit % 8)) & 1;
}

uint32_t length_faults(const FramePlan &plan, uint32_t port) {
  uint32_t count = 0;
  for (uint32_t c = 0; c < plan.desc.chirps(); ++c) count += length_fault(plan.fault_of(c, port)) ? 1 : 0;
  return count;
}

// Check the port outcome of one one-beat fragment of a frame that is done
void check_one_beat(ControlRunner &runner, uint32_t index, uint32_t chirp, uint32_t mmic) {
  hr_unit::Checker &checker = runner.checker();
  const FramePlan &plan = runner.plan(index);
  const FragmentRecord *record = find_record(runner, mmic, plan.number, chirp);
  if (!checker.check(record != nullptr && record->header_seen && record->trailer_seen &&
                         record->header_cycle == record->trailer_cycle,
                     "frame %u: chirp %u of MMIC %u was not taken as one beat with tlast", index, chirp, mmic)) {
    return;
  }
  const bool bit = map_bit(runner, index, chirp, mmic);
  checker.progress("frame %u: one-beat fragment of chirp %u MMIC %u taken at cycle %llu (stamp %u), map bit %d", index,
                   chirp, mmic, static_cast<ull>(record->header_cycle), runner.bench().stamp(record->header_cycle),
                   bit);
  checker.check(!bit, "frame %u: fragment map bit of chirp %u MMIC %u set for a one-beat fragment", index, chirp, mmic);
}

// Frame 0 sends chirp 2 of MMIC 1 as its header beat alone, into an empty skid FIFO. Frame 1 mixes one-beat
// fragments with the other faults: a whole chirp of bad fragments, one-beat fragments after a long and a short
// fragment and after a dropped one, two in a row, one right behind a delayed good fragment and one late at the
// aligner.
CaseSpec one_beat_fragment() {
  CaseSpec spec;
  spec.name = "one-beat-fragment";
  spec.seed = 601;
  spec.cycle_limit = 300'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (!runner.prepare(hr::Limits{})) return runner.finish();
    Bench &bench = runner.bench();

    // Run the first frame alone, so that the port counters hold its faults only
    runner.start(0x0A00, kIrqAll);
    runner.write_tables(0);
    runner.push(runner.plan(0).desc);
    runner.push(runner.plan(1).desc);
    runner.enable();
    runner.send(0, runner.cycle() + 10, 0x0A00);
    if (!runner.wait_done(0, kFrameLimit)) return runner.finish();

    // Check the first frame's fragment and its port
    const FramePlan &first = runner.plan(0);
    const FragmentRecord *before = find_record(runner, 1, first.number, 1);
    const FragmentRecord *single = find_record(runner, 1, first.number, 2);
    if (checker.check(before != nullptr && single != nullptr, "frame 0: port 1 sent no chirp 1 or 2")) {
      const uint64_t gap = single->header_cycle - before->trailer_cycle;
      checker.progress("frame 0: port 1 idle for %llu cycles before the one-beat fragment, tready low for %llu cycles",
                       static_cast<ull>(gap), static_cast<ull>(bench.tready_low_cycles(1)));
      checker.check(gap > 64 && bench.tready_low_cycles(1) == 0,
                    "frame 0: the one-beat fragment did not meet an empty skid FIFO");
    }
    check_one_beat(runner, 0, 2, 1);
    const uint32_t length = bench.apb_read(kCountLength + 4);
    const uint32_t sent = length_faults(first, 1);
    checker.progress("frame 0: length-error counter of port 1 reads %u, %u sent", length, sent);
    checker.check(length == sent, "frame 0: port 1 counted %u length errors, %u sent", length, sent);

    // Run and check the mixed frame
    runner.send(1, runner.cycle() + 10, 0x0A01);
    if (!runner.wait_done(1, kFrameLimit)) return runner.finish();
    const FramePlan &second = runner.plan(1);
    for (const FaultSpec &fault : second.faults) {
      if (fault.fault == Fault::kOneBeat) check_one_beat(runner, 1, fault.chirp, fault.mmic);
    }
    runner.check_stats(0, {0, 0, 0, 0});
    runner.check_stats(1, {0, 0, 0, 0});
    runner.check_counters({0, 1}, 0, true);
    runner.check_status(0xFFFFFFFF, 0, "after the last frame");
    return runner.finish();
  };

  // Triggers 170 cycles apart and every fragment starting 6 cycles after its trigger
  FrameSpec first = tiny_frame(0);
  first.desc.chirp_timeout = 300;
  first.trigger_period = 170;
  first.faults = {{2, 1, Fault::kOneBeat}};
  FrameSpec second = first;
  second.desc = make_descriptor(kControlFamily, 4, 16, tx_slots(1), 4, 4, 1);
  second.desc.chirp_timeout = 300;

  // Chirp 8 of MMIC 3 leaves 165 cycles late and ends before its deadline, with the one-beat fragment of chirp 9
  // right behind it. Chirp 11 of MMIC 0 leaves 400 cycles late, after its deadline.
  second.faults = {
      {0, 2, Fault::kOneBeat}, {1, 0, Fault::kOneBeat}, {1, 1, Fault::kCrc},     {1, 2, Fault::kShort},
      {1, 3, Fault::kOneBeat}, {3, 2, Fault::kLong},    {4, 2, Fault::kOneBeat}, {5, 1, Fault::kOneBeat},
      {6, 1, Fault::kOneBeat}, {6, 0, Fault::kDrop},    {7, 0, Fault::kOneBeat}, {9, 3, Fault::kOneBeat},
      {11, 0, Fault::kOneBeat}, {12, 3, Fault::kShort}, {13, 3, Fault::kOneBeat}, {15, 1, Fault::kOneBeat},
  };
  second.delays = {{8, 3, 165}, {11, 0, 400}};
  spec.frames = {first, second};
  spec.skew = {2, 2, 2, 2};
  return spec;
}

// An all-zero frame at RANK 1, offsets 0 and C = 1, in which every cell ties and is detected, then strong
// targets clamped at MAP_SHIFT 0 beyond a small capacity
CaseSpec overflow_count() {
  CaseSpec spec;
  spec.name = "overflow-count";
  spec.seed = 602;
  spec.cycle_limit = 300'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (!runner.prepare(hr::Limits{})) return runner.finish();
    Bench &bench = runner.bench();

    // Refuse scenes that leave fewer than two detections unforwarded or drop no record
    const FramePlan &zero = runner.plan(0);
    const FramePlan &clamped = runner.plan(1);
    checker.progress("frame 1: model gives %llu map clamp events", static_cast<ull>(clamped.post_counts.map_clamp));
    checker.check(zero.report.not_forwarded >= 2, "frame 0: model leaves %u detections unforwarded, need 2 or more",
                  zero.report.not_forwarded);
    checker.check(clamped.post_counts.map_clamp > 0 && clamped.report.not_forwarded >= 2 &&
                      clamped.report.dropped > 0,
                  "frame 1: model gives %llu map clamp events, %u detections not forwarded and %u records dropped, "
                  "need each above 0 and 2 or more not forwarded",
                  static_cast<ull>(clamped.post_counts.map_clamp), clamped.report.not_forwarded,
                  clamped.report.dropped);
    if (checker.errors() != 0) return runner.finish();

    runner.start(0x0B00, kIrqAll);
    runner.write_tables(0);
    runner.push(zero.desc);
    runner.push(clamped.desc);
    runner.enable();

    // Run each frame and read the counter after it
    uint64_t expected = 0;
    uint64_t start = runner.cycle() + 10;
    for (uint32_t k = 0; k < 2; ++k) {
      const FramePlan &plan = runner.plan(k);
      const uint64_t last = runner.send(k, start, 0x0B00 + k);
      if (!runner.wait_done(k, kFrameLimit)) return runner.finish();
      start = last + 2000 > runner.cycle() ? last + 2000 : runner.cycle() + 10;
      expected += plan.report.dropped + plan.report.not_forwarded;
      const uint32_t count = bench.apb_read(kCountListOverflow);
      checker.progress("frame %u: model gives %u detections, %u not forwarded, %u records dropped; list-overflow "
                       "counter reads %u, expected %llu",
                       k, plan.report.detections, plan.report.not_forwarded, plan.report.dropped, count,
                       static_cast<ull>(expected));
      checker.check(count == expected, "frame %u: list-overflow counter reads %u, expected %llu", k, count,
                    static_cast<ull>(expected));
    }
    runner.check_stats(0, {0, 0, 0, 0});
    runner.check_stats(1, {0, 0, 0, 0});
    runner.check_counters({0, 1}, 0, true);
    runner.check_status(0xFFFFFFFF, 0, "after the last frame");
    return runner.finish();
  };
  FrameSpec zero = tiny_frame(0);
  zero.desc.rank = 1;
  zero.desc.offset_range = 0;
  zero.desc.offset_doppler = 0;
  zero.desc.list_capacity = 1;
  FrameSpec clamped = tiny_frame(1);
  clamped.desc.map_shift = 0;
  clamped.desc.list_capacity = 3;
  spec.frames = {zero, clamped};
  spec.memory.reorder = true;
  return spec;
}

// Reads completed on the Doppler engine's ID
class DopplerReads : public MemoryObserver {
 public:
  void write_issued(const Burst &, uint64_t) override {}
  void write_completed(const Burst &, uint64_t) override {}
  void read_issued(const Burst &, uint64_t) override {}
  void read_completed(const Burst &burst, uint64_t) override { completed += burst.id == kIdDoppler ? 1 : 0; }
  uint64_t completed = 0;
};

// Reduced build, AR ready in 10 % of cycles and read data one cycle after the AR. Once the first Doppler read has
// returned, one R beat with the Doppler ID, OKAY and RLAST comes while the Doppler engine's next AR waits for
// ARREADY with no read outstanding on that ID.
CaseSpec stray_read_waiting() {
  CaseSpec spec;
  spec.name = "stray-read-waiting";
  spec.seed = 603;
  spec.cycle_limit = 400'000;
  spec.control = [](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                    VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (!runner.prepare(reduced_limits())) return runner.finish();
    ControlBench &bench = runner.bench();
    AxiMemory &memory = bench.memory();
    DopplerReads reads;
    memory.add_watcher(&reads);

    // Watch the AR channel for the moment, then for the block taking the beat
    bool injected = false;
    bool taken = false;
    bool waiting_at_take = false;
    uint32_t outstanding_at_take = 0;
    bench.on_cycle([&](uint64_t cycle) {
      const Vtb &top = bench.top();
      const bool ar_waiting = top.m_axi_arvalid && !top.m_axi_arready && top.m_axi_arid == kIdDoppler;
      if (!injected && reads.completed > 0 && ar_waiting && memory.outstanding_reads(kIdDoppler) == 0) {
        injected = true;
        memory.inject_read_beat(kIdDoppler, kRespOkay, true);
        checker.progress("cycle %llu: Doppler AR at 0x%llx waits with no read outstanding on ID %u after %llu "
                         "Doppler reads, R beat offered from the next cycle",
                         static_cast<ull>(cycle), static_cast<ull>(top.m_axi_araddr), kIdDoppler,
                         static_cast<ull>(reads.completed));
      }
      if (injected && !taken && memory.stray_responses() > 0) {
        taken = true;
        waiting_at_take = ar_waiting;
        outstanding_at_take = memory.outstanding_reads(kIdDoppler);
        checker.progress("cycle %llu: R beat taken, Doppler AR %s, %u reads outstanding on ID %u",
                         static_cast<ull>(cycle), ar_waiting ? "still waiting" : "not waiting", outstanding_at_take,
                         kIdDoppler);
      }
    });

    runner.start(0x0C00, kIrqAll);
    runner.write_tables(0);
    runner.push(runner.plan(0).desc);
    runner.enable();
    runner.send(0, runner.cycle() + 10, 0x0C00);
    const bool done = runner.wait_done(0, kFrameLimit);
    checker.check(injected && taken, "the R beat was %s", injected ? "offered but never taken" : "never offered");
    checker.check(!taken || (waiting_at_take && outstanding_at_take == 0),
                  "the R beat was taken with the Doppler AR %s and %u reads outstanding on its ID",
                  waiting_at_take ? "waiting" : "not waiting", outstanding_at_take);
    if (!done) {
      checker.progress("STATUS 0x%08x, %u reads outstanding", bench.apb_read(kRegStatus), memory.outstanding_reads());
      return runner.finish();
    }
    runner.check_stats(0, {0, 0, 0, 0});
    runner.check_counters({0}, 0, true);
    runner.check_status(0xFFFFFFFF, 0, "after the frame");
    return runner.finish();
  };
  spec.frames = {tiny_frame(0)};
  spec.memory.ar_ready = 0.1;
  spec.memory.read_latency = 1;
  return spec;
}

}  // namespace

std::vector<std::string> edge_case_names() { return {"one-beat-fragment", "overflow-count", "stray-read-waiting"}; }

bool find_edge_case(const std::string &name, CaseSpec *spec) {
  if (name == "one-beat-fragment") {
    *spec = one_beat_fragment();
  } else if (name == "overflow-count") {
    *spec = overflow_count();
  } else if (name == "stray-read-waiting") {
    *spec = stray_read_waiting();
  } else {
    return false;
  }
  return true;
}

}  // namespace top_tb

// Abort, reset, sequencer and corner cases
#include <algorithm>
#include <cctype>
#include <string>

#include "control_runner.h"
#include "tables.h"

namespace top_tb {

namespace {

using ull = unsigned long long;
using Flow = void (*)(ControlRunner &);

// The abort completes within this many cycles of the later of its write and the last response
constexpr uint64_t kAbortBound = 2048;

constexpr uint32_t kIrqEverything = kIrqAll;
constexpr uint64_t kFrameLimit = 400'000;

constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kRespDecerr = 3;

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

CaseSpec control_case(const char *name, uint64_t seed, uint64_t cycle_limit, Flow flow,
                      hr::Limits limits = hr::Limits{}) {
  CaseSpec spec;
  spec.name = name;
  spec.seed = seed;
  spec.cycle_limit = cycle_limit;
  spec.control = [flow, limits](const CaseSpec &own, const std::string &scenes, hr_unit::Checker &checker,
                                VerilatedContext *context) {
    ControlRunner runner(own, scenes, checker, context);
    if (runner.prepare(limits)) flow(runner);
    return runner.finish();
  };
  return spec;
}

FrameSpec small_frame(uint32_t index) {
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 6, 32, {0, 1}, 4, 4, index);
  frame.trigger_period = 400;
  return frame;
}

MemoryConfig busy_memory() {
  MemoryConfig memory;
  memory.read_latency = 144;
  memory.write_latency = 144;
  memory.aw_ready = 0.5;
  memory.w_grant = 0.5;
  memory.b_offer = 0.5;
  memory.ar_ready = 0.5;
  memory.r_grant = 0.5;
  memory.reorder = true;
  return memory;
}

// Reset, the tables of every bank in use, the first descriptors and the enable
void configure(ControlRunner &runner, uint32_t first_number) {
  runner.start(first_number, kIrqEverything);
  std::vector<uint32_t> banks;
  for (uint32_t k = 0; k < runner.frames(); ++k) {
    if (std::find(banks.begin(), banks.end(), runner.plan(k).bank) != banks.end()) continue;
    banks.push_back(runner.plan(k).bank);
    runner.write_tables(runner.plan(k).bank);
  }
  const uint32_t ring = std::min<uint32_t>(runner.frames(), 4);
  for (uint32_t k = 0; k < ring; ++k) runner.push(runner.plan(k).desc);
  runner.enable();
}

void finish_frames(ControlRunner &runner, const std::vector<std::array<uint32_t, 4>> &memory_errors, bool ports) {
  std::vector<uint32_t> done;
  for (uint32_t k = 0; k < runner.frames(); ++k) {
    runner.check_stats(k, memory_errors.empty() ? std::array<uint32_t, 4>{} : memory_errors[k]);
    done.push_back(k);
  }
  runner.check_counters(done, 0, ports);
  runner.check_status(0xFFFFFFFF, 0, "after the last frame");
}

// Frames one after another, each starting 2,000 cycles after the previous one's last trigger
void sequence(ControlRunner &runner) {
  configure(runner, 0xFFFE);
  uint64_t start = runner.cycle() + 50;
  for (uint32_t k = 0; k < runner.frames(); ++k) {
    const uint64_t last = runner.send(k, start, 0xFFFE + k);
    start = last + 2000;
    if (k + 4 < runner.frames()) {
      runner.run_until([&runner, k] { return runner.bench().tracker().started(k); }, kFrameLimit, "frame start");
      runner.push(runner.plan(k + 4).desc);
    }
  }
  for (uint32_t k = 0; k < runner.frames(); ++k) runner.wait_done(k, kFrameLimit);
}

// Corner cases of the requirements

CaseSpec chirp_gap() {
  CaseSpec spec = control_case("chirp-gap", 201, 400'000, [](ControlRunner &runner) {
    sequence(runner);
    finish_frames(runner, {}, true);
  });
  FrameSpec frame = small_frame(0);
  frame.faults = {{5, 2, Fault::kDrop}, {6, 2, Fault::kDrop}, {7, 2, Fault::kDrop}, {12, 0, Fault::kDrop}};
  spec.frames = {frame};
  spec.skew = {0, 30, 60, 90};
  return spec;
}

CaseSpec stalled_mmic() {
  CaseSpec spec = control_case("stalled-mmic", 202, 400'000, [](ControlRunner &runner) {
    sequence(runner);
    finish_frames(runner, {}, true);
  });

  // A stalled fragment reaches the aligner while the next chirp is open and still lacks that MMIC, and holds up
  // the next fragment of its port
  FrameSpec frame = small_frame(0);
  frame.trigger_period = 800;
  frame.desc.chirp_timeout = 400;
  frame.desc.frame_timeout = 40000;
  frame.late_delay = 900;
  frame.faults = {{7, 1, Fault::kLate}, {20, 3, Fault::kLate}, {21, 3, Fault::kLate}};
  spec.frames = {frame};
  return spec;
}

CaseSpec desc_change() {
  CaseSpec spec = control_case("desc-change", 203, 500'000, [](ControlRunner &runner) {
    runner.start(0x0100, kIrqEverything);
    runner.write_tables(0);
    runner.push(runner.plan(0).desc);
    runner.enable();
    runner.send(0, runner.cycle() + 50, 0x0100);

    // New tables and descriptor while frame 0's Doppler pass runs
    runner.run_until([&runner] { return runner.bench().tracker().in_post(0); }, kFrameLimit, "post of frame 0");
    runner.bench().apb_write(doppler_window_address(0, 1), 0, true);
    runner.write_tables(1);
    runner.push(runner.plan(1).desc);
    runner.checker().check(runner.bench().tracker().in_post(0), "frame 0 left post before the descriptor change");
    runner.send(1, runner.cycle() + 20, 0x0101);
    runner.run_for(100);
    runner.checker().check(runner.bench().tracker().in_post(0) && runner.bench().tracker().started(1),
                           "frame 1 did not start during frame 0's post stage");
    runner.wait_done(0, kFrameLimit);
    runner.wait_done(1, kFrameLimit);
    finish_frames(runner, {}, true);
  });
  FrameSpec second;
  second.desc = make_descriptor(kControlFamily, 7, 48, {2, 0, 1}, 4, 4, 1);
  second.bank = 1;
  second.trigger_period = 500;
  spec.frames = {small_frame(0), second};
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;
  return spec;
}

CaseSpec list_overflow() {
  CaseSpec spec = control_case("list-overflow", 204, 400'000, [](ControlRunner &runner) {
    const hr::ReportResult &first = runner.plan(0).report;
    runner.checker().check(first.not_forwarded > 0 && first.dropped > 0,
                           "frame 0: model drops %u records and forwards all but %u detections, need both above 0",
                           first.dropped, first.not_forwarded);
    sequence(runner);
    finish_frames(runner, {}, true);
  });
  FrameSpec first = small_frame(0);
  first.desc.list_capacity = 5;
  FrameSpec second = small_frame(1);
  second.desc.list_capacity = 1;
  spec.frames = {first, second};
  spec.memory.reorder = true;
  return spec;
}

// Row write error in ingest during the previous frame's post, then tile and gather read errors, then a clean
// frame, all answered with one response code
template <uint32_t kResponse>
void write_error_flow(ControlRunner &runner) {
  configure(runner, 0x0200);
  runner.set_exact_memory_error(true);
  const FramePlan &plan = runner.plan(1);
  runner.checker().progress("errors answered with %s", kResponse == kRespDecerr ? "DECERR" : "SLVERR");

  // One row in the middle of frame 1's buffer, B because frame 0 holds A
  ErrorRule row_error;
  row_error.write = true;
  row_error.id = kIdCubeWriter;
  row_error.low = 0x1'0400'0000 + plan.buffer_bytes() / 2;
  row_error.high = row_error.low + 64;
  row_error.response = kResponse;
  runner.bench().memory().add_error(row_error);

  const uint64_t last = runner.send(0, runner.cycle() + 50, 0x0200);
  runner.send(1, last + 200, 0x0201);
  runner.run_until([&runner] { return runner.bench().tracker().memory_error(1); }, kFrameLimit, "row write error");
  runner.checker().progress("row write error answered at cycle %llu, frame 0 %s", static_cast<ull>(runner.cycle()),
                            runner.bench().tracker().in_post(0) ? "in post" : "not in post");
  runner.checker().check(runner.bench().tracker().in_post(0), "the row write error came outside frame 0's post stage");
  runner.wait_done(0, kFrameLimit);
  runner.wait_done(1, kFrameLimit);
  runner.checker().check(runner.bench().tracker().memory_error(1) && !runner.bench().tracker().memory_error(0),
                         "the row write error did not land on frame 1 alone");

  // Tile read error, then gather read error, then a clean frame
  const int ids[2] = {static_cast<int>(kIdDoppler), static_cast<int>(kIdAngle)};
  for (uint32_t k = 2; k < 5; ++k) {
    if (k < 4) {
      ErrorRule read_error;
      read_error.write = false;
      read_error.id = ids[k - 2];
      read_error.low = 0;
      read_error.high = ~0ull;
      read_error.response = kResponse;
      runner.bench().memory().add_error(read_error);
    }
    if (k == 4) runner.push(runner.plan(4).desc);
    runner.send(k, runner.cycle() + 50, 0x0200 + k);
    runner.wait_done(k, kFrameLimit);
    runner.checker().check(runner.bench().tracker().memory_error(k) == (k < 4), "frame %u: memory error %d", k,
                           runner.bench().tracker().memory_error(k));
  }
  finish_frames(runner, {{0, 0, 0, 0}, {1, 0, 0, 0}, {0, 1, 0, 0}, {0, 0, 1, 0}, {0, 0, 0, 0}}, true);
}

CaseSpec write_error(const char *name, uint64_t seed, Flow flow) {
  CaseSpec spec = control_case(name, seed, 800'000, flow);
  spec.frames = {small_frame(0), small_frame(1), small_frame(2), small_frame(3), small_frame(4)};
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;
  return spec;
}

// Error on a raw write of frame 1 while frame 0 is in post, then a clean frame. The error belongs to frame 1,
// whose chirps were captured, and never to the frame in post.
CaseSpec raw_error() {
  CaseSpec spec = control_case("raw-error", 213, 600'000, [](ControlRunner &runner) {
    configure(runner, 0x0300);
    runner.set_exact_memory_error(true);
    const FramePlan &plan = runner.plan(1);

    // Answer the first raw write of frame 1 with SLVERR
    ErrorRule rule;
    rule.write = true;
    rule.id = kIdRaw;
    rule.low = plan.desc.raw_address;
    rule.high = plan.desc.raw_address + plan.raw_bytes();
    runner.bench().memory().add_error(rule);

    const uint64_t last = runner.send(0, runner.cycle() + 50, 0x0300);
    runner.send(1, last + 200, 0x0301);
    runner.run_until([&runner] { return runner.bench().tracker().memory_error(1); }, kFrameLimit, "raw write error");
    Bench &bench = runner.bench();
    runner.checker().progress("raw write error answered at cycle %llu, frame 0 %s, frame 1 %s",
                              static_cast<ull>(runner.cycle()), bench.tracker().in_post(0) ? "in post" : "not in post",
                              bench.tracker().started(1) ? "in ingest" : "not started");
    runner.checker().check(bench.tracker().in_post(0) && bench.tracker().started(1) && !bench.tracker().in_post(1),
                           "the raw write error was not answered while frame 0 was in post and frame 1 in ingest");

    runner.wait_done(0, kFrameLimit);
    runner.wait_done(1, kFrameLimit);
    runner.checker().check(bench.tracker().memory_error(1) && !bench.tracker().memory_error(0),
                           "the raw write error did not land on frame 1 alone");
    runner.send(2, runner.cycle() + 50, 0x0302);
    runner.wait_done(2, kFrameLimit);
    runner.checker().check(!bench.tracker().memory_error(2), "frame 2 marked bad");
    finish_frames(runner, {}, true);
  });

  // Frame 1 captures chirps 2 to 5 into a region of its own
  FrameSpec captured = small_frame(1);
  captured.desc.raw_address = 0x1'0C00'0000;
  captured.desc.raw_first = 2;
  captured.desc.raw_count = 4;
  spec.frames = {small_frame(0), captured, small_frame(2)};
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;
  return spec;
}

// DECERR on a raw write and on a Doppler output write of frame 0, then an error on the header write of frames 1
// and 2, with late and length faults on the ports that the other cases leave clean
CaseSpec response_errors() {
  CaseSpec spec = control_case("response-errors", 215, 600'000, [](ControlRunner &runner) {
    hr_unit::Checker &checker = runner.checker();
    FrameTracker &tracker = runner.bench().tracker();
    configure(runner, 0x0A00);
    runner.set_exact_memory_error(true);

    // Send the frames 2,000 cycles apart, so that frame 1 arrives during frame 0's post stage
    uint64_t start = runner.cycle() + 50;
    for (uint32_t k = 0; k < runner.frames(); ++k) start = runner.send(k, start, 0x0A00 + k) + 2000;
    for (uint32_t k = 0; k < runner.frames(); ++k) runner.wait_done(k, kFrameLimit);

    // Check that each frame owns its own errors
    for (uint32_t k = 0; k < runner.frames(); ++k) {
      checker.progress("frame %u: error responses of ID 1 %llu, ID 2 %llu, ID 4 %llu", k,
                       static_cast<ull>(tracker.memory_errors(k, kIdRaw)),
                       static_cast<ull>(tracker.memory_errors(k, kIdDoppler)),
                       static_cast<ull>(tracker.memory_errors(k, kIdReport)));
    }
    checker.check(tracker.memory_errors(0, kIdRaw) == 1 && tracker.memory_errors(0, kIdDoppler) == 1,
                  "frame 0 does not own the raw and the output write errors");
    checker.check(tracker.memory_errors(1, kIdReport) == 1 && tracker.memory_errors(2, kIdReport) == 1,
                  "frames 1 and 2 do not own their header write errors");
    checker.check(runner.post_errors(0)[1] == 1, "the output write error did not return in frame 0's post stage");

    // Check the blocks, which count no raw error and are written before the header's own response
    finish_frames(runner, {{0, 1, 0, 0}, {0, 0, 0, 0}, {0, 0, 0, 0}}, true);
  });

  // Frame 0 captures chirps 2 to 5. Frame 1 has late fragments on MMIC 0 and 2 and a short one on MMIC 1. Every
  // frame triggers at 800 cycles, above the 512-cycle readout of a chirp, so that no chirp of frame 1 waits behind
  // frame 0's readout and misses the short chirp timeout.
  FrameSpec captured = small_frame(0);
  captured.desc.raw_address = 0x1'0C00'0000;
  captured.desc.raw_first = 2;
  captured.desc.raw_count = 4;
  FrameSpec faulty = small_frame(1);
  faulty.desc.chirp_timeout = 400;
  faulty.desc.frame_timeout = 40000;
  faulty.late_delay = 900;
  faulty.faults = {{7, 0, Fault::kLate}, {20, 2, Fault::kLate}, {12, 1, Fault::kShort}};
  FrameSpec clean = small_frame(2);
  for (FrameSpec *frame : {&captured, &faulty, &clean}) frame->trigger_period = 800;
  spec.frames = {captured, faulty, clean};
  spec.memory.read_latency = 60;
  spec.memory.write_latency = 60;
  spec.memory.reorder = true;

  // Answer frame 0's first raw write and first group-0 output write with DECERR
  const hr::Descriptor &desc = captured.desc;
  ErrorRule raw;
  raw.id = kIdRaw;
  raw.low = desc.raw_address;
  raw.high = desc.raw_address + uint64_t{16} * desc.samples() * 4 * desc.raw_count;
  raw.response = kRespDecerr;
  ErrorRule output;
  output.id = kIdDoppler;
  output.low = spec.spare;
  output.high = spec.spare + uint64_t{desc.channels()} * desc.doppler() * 64;
  output.response = kRespDecerr;
  spec.errors = {raw, output};

  // Answer the header writes of frames 1 and 2 with SLVERR and DECERR
  for (uint32_t k = 1; k < 3; ++k) {
    ErrorRule header;
    header.id = kIdReport;
    header.low = spec.frames[k].desc.list_address;
    header.high = header.low + 64;
    header.response = k == 1 ? kRespSlverr : kRespDecerr;
    spec.errors.push_back(header);
  }
  return spec;
}

// Writes held back by a slow W channel and one post write slot, gathers competing with tile reads, and APB reads
// of every table while the frame uses it

constexpr const char *kTableNames[5] = {"range window", "Doppler window", "RX calibration", "VA calibration",
                                        "antenna"};

// Read entry `step` of the bank 0 tables in turn, returning the table and the cycles the read took
uint32_t read_table_entry(ControlRunner &runner, const hr::Descriptor &desc, uint32_t step, uint64_t *cycles) {
  const hr::Tables &tables = runner.tables();
  const uint32_t sizes[5] = {desc.samples(), desc.doppler(), 16, desc.channels(), desc.channels()};
  uint32_t entry = step % (sizes[0] + sizes[1] + sizes[2] + sizes[3] + sizes[4]);
  uint32_t table = 0;
  while (entry >= sizes[table]) entry -= sizes[table++];
  uint16_t address = 0;
  uint32_t want = 0;
  switch (table) {
    case 0:
      address = range_window_address(0, entry);
      want = static_cast<uint16_t>(tables.range_window[0][entry]);
      break;
    case 1:
      address = doppler_window_address(0, entry);
      want = static_cast<uint16_t>(tables.doppler_window[0][entry]);
      break;
    case 2:
      address = rx_cal_address(0, entry);
      want = cal_word(tables.rx_cal[0][entry]);
      break;
    case 3:
      address = va_cal_address(0, entry);
      want = cal_word(tables.va_cal[0][entry]);
      break;
    default:
      address = antenna_address(0, entry);
      want = tables.antenna[0][entry];
      break;
  }
  const uint64_t start = runner.cycle();
  const uint32_t got = runner.bench().apb_read(address);
  *cycles = runner.cycle() - start;
  runner.checker().check(got == want, "cycle %llu: table entry at 0x%04x reads 0x%08x, written 0x%08x",
                         static_cast<ull>(start), address, got, want);
  return table;
}

CaseSpec mem_throttle() {
  CaseSpec spec = control_case("mem-throttle", 217, 1'200'000, [](ControlRunner &runner) {
    Bench &bench = runner.bench();
    hr_unit::Checker &checker = runner.checker();
    FrameTracker &tracker = bench.tracker();
    configure(runner, 0x0C00);
    runner.allow_irq(kIrqRawIncomplete);

    // Leave the post class one write slot and give the angle engine the smallest read share
    bench.apb_write(kRegReserved, 31);
    bench.apb_write(kRegReadWeights, 0x01FF);
    checker.check(bench.apb_read(kRegReserved) == 31 && bench.apb_read(kRegReadWeights) == 0x01FF,
                  "MEM_RESERVED or MEM_READ_WEIGHTS did not take its value");

    // Read the tables in turn until the frame is done. A read of a table that a unit is using waits for the
    // unit, which in the Doppler pass took 4,578 cycles, so the accesses may wait up to 20,000 cycles here.
    const hr::Descriptor &desc = runner.plan(0).desc;
    bench.set_apb_timeout(20'000);
    runner.send(0, runner.cycle() + 50, 0x0C00);
    uint32_t reads = 0;
    uint64_t longest[5] = {};
    const uint64_t limit = runner.cycle() + kFrameLimit;
    while (!tracker.done(0) && runner.cycle() < limit) {
      uint64_t cycles = 0;
      const uint32_t table = read_table_entry(runner, desc, reads++, &cycles);
      longest[table] = std::max(longest[table], cycles);
      runner.step();
    }
    runner.wait_done(0, kFrameLimit);
    checker.progress("%u table entries read while the frame ran", reads);
    for (uint32_t table = 0; table < 5; ++table) {
      checker.progress("longest %s read: %llu cycles", kTableNames[table], static_cast<ull>(longest[table]));
    }
    bench.set_apb_timeout(1000);
    finish_frames(runner, {}, true);
  });

  // Use N 128, K 64 and targets in every range group, so that gathers of group 0 meet the tile reads of group 3
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 7, 64, {0, 1}, 4, 4, 0);
  frame.desc.raw_address = 0x1'0C00'0000;
  frame.desc.raw_first = 4;
  frame.desc.raw_count = 4;
  frame.trigger_period = 700;
  spec.frames = {frame};
  spec.min_detections = 4;
  spec.memory.read_latency = 4;
  spec.memory.write_latency = 300;
  spec.memory.w_grant = 0.2;
  spec.memory.ar_ready = 0.25;
  return spec;
}

// Sequencer and register rules

void register_rules(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();

  // Unaligned, unmapped and read-only addresses
  const uint16_t unmapped[] = {0x0054, 0x00FC, 0x0174, 0x0900, 0x3FFC, 0x6880, 0x7300, 0x7B00, 0x8000, 0xFFFC};
  for (uint16_t address : unmapped) {
    bench.apb_read(address, true);
    bench.apb_write(address, 0x12345678, true);
  }
  bench.apb_read(kRegCtrl + 1, true);
  bench.apb_write(kRegIrqEnable + 2, 0xFFFF, true);
  const uint16_t read_only[] = {kRegId, kRegVersion, kRegStatus, kRegRingConsumer, kRegFrameNumber, kRegRawStatus,
                                kCountChirpsClosed};
  for (uint16_t address : read_only) {
    const uint32_t before = bench.apb_read(address);
    bench.apb_write(address, ~before, true);
    checker.check(bench.apb_read(address) == before, "read-only 0x%04x changed by a refused write", address);
  }

  // Byte strobes on a register and reserved bits
  bench.apb_write(kRegExpectedFrame, 0x1234);
  bench.apb_write(kRegExpectedFrame, 0xABCD, false, 0x2);
  checker.check(bench.apb_read(kRegExpectedFrame) == 0xAB34, "EXPECTED_FRAME byte write gave 0x%04x",
                bench.apb_read(kRegExpectedFrame));
  const std::pair<uint16_t, uint32_t> widths[] = {{kRegIrqEnable, 0x3FF},   {kRegExpectedFrame, 0xFFFF},
                                                  {kRegStatusMask, 0xFF},   {kRegWriteWeights, 0xFFFF},
                                                  {kRegReadWeights, 0xFFFF}, {kRegReserved, 0x3F},
                                                  {kRegSkewShift, 0x1F}};
  for (const auto &[address, mask] : widths) {
    const uint32_t before = bench.apb_read(address);
    bench.apb_write(address, 0xFFFFFFFF);
    const uint32_t got = bench.apb_read(address);
    checker.check(got == mask, "register 0x%04x reads 0x%08x after writing all ones, expected 0x%08x", address, got,
                  mask);
    bench.apb_write(address, before);
  }

  // Table writes need every strobe
  const uint16_t entry = rx_cal_address(1, 2);
  bench.apb_write(entry, 0x11112222);
  bench.apb_write(entry, 0x33334444, true, 0x3);
  checker.check(bench.apb_read(entry) == 0x11112222, "table entry changed by a write with PSTRB 0x3");
}

// Descriptor words of frame 0 with one field broken, as the model decodes them
void broken(const hr::Descriptor &base, int which, uint32_t words[16]) {
  hr::encode_descriptor(base, words);
  switch (which) {
    case 0: words[0] = (words[0] & ~(0x3FFu << 12)) | (40u << 12); break;  // K not a multiple of 16
    case 1: words[0] = (words[0] & ~0xFFu) | 12u | (7u << 4); break;         // T D of 1,536
    case 2: words[7] = (words[7] & ~(0x3FFu << 8)) | (32u << 8); break;      // RAW_FIRST at T D, no capture
    default: words[8] = 0; break;                                            // chirp timeout 0
  }
}

CaseSpec seq_regs() {
  CaseSpec spec = control_case("seq-regs", 206, 600'000, [](ControlRunner &runner) {
    Bench &bench = runner.bench();
    hr_unit::Checker &checker = runner.checker();
    FrameTracker &tracker = bench.tracker();
    const uint32_t first = 0x4000;
    runner.start(first, 0);
    runner.allow_irq(kIrqFrameSkipped | kIrqDescRefused);
    register_rules(runner);
    check_register_map(bench, checker);
    runner.set_expected_frame(first);
    runner.write_tables(0);
    runner.enable();

    // Ring empty and nothing loaded: the frame is skipped, and the lines follow IRQ_ENABLE
    runner.set_auto_irq(false);
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    checker.check(bench.apb_read(kRegIrqStatus) == kIrqFrameSkipped, "IRQ_STATUS 0x%03x after a skipped frame",
                  bench.apb_read(kRegIrqStatus));
    checker.check(bench.apb_read(kCountFramesSkipped) == 1, "frames-skipped counter differs from 1");
    checker.check((bench.apb_read(kRegFrameNumber) & 0xFFFF) == first, "FRAME_NUMBER after the skipped frame");
    runner.check_status(0xFFFFFFFF, 0, "after a skipped frame, ABORT_DONE cleared and nothing owned");
    checker.check(!bench.top().irq_error && !bench.top().irq_frame_done, "interrupt line high with IRQ_ENABLE 0");
    bench.apb_write(kRegIrqEnable, kIrqFrameDone);
    runner.run_for(3);
    checker.check(!bench.top().irq_error && !bench.top().irq_frame_done, "interrupt line high for a disabled bit");
    bench.apb_write(kRegIrqEnable, kIrqFrameSkipped);
    runner.run_for(1);
    checker.check(bench.top().irq_error && !bench.top().irq_frame_done,
                  "irq_error low a cycle after enabling a set FRAME_SKIPPED");
    bench.apb_write(kRegIrqStatus, ~kIrqFrameSkipped);
    runner.run_for(2);
    checker.check(bench.top().irq_error, "writing 0 to FRAME_SKIPPED cleared it");
    bench.apb_write(kRegIrqStatus, kIrqFrameSkipped);
    runner.run_for(2);
    checker.check(!bench.top().irq_error && bench.apb_read(kRegIrqStatus) == 0, "W1C left FRAME_SKIPPED set");

    // Four refused descriptors fill the ring, which refuses a fifth
    uint32_t words[16];
    for (int which = 0; which < 4; ++which) {
      broken(runner.plan(0).desc, which, words);
      checker.check(!hr::descriptor_valid(hr::decode_descriptor(words), hr::Limits{}),
                    "broken descriptor %d passes the model", which);
      runner.push(words);
    }
    runner.push(words, true);
    runner.check_status(0x700, 4u << 8, "with four descriptors in the ring");

    // Refused descriptors leave the ring with DESC_REFUSED alone
    for (uint32_t i = 0; i < 4; ++i) {
      runner.pulse_frame_start(runner.cycle() + 2);
      runner.run_for(40);
      const uint32_t status = bench.apb_read(kRegIrqStatus);
      checker.check(status == kIrqDescRefused, "IRQ_STATUS 0x%03x after refused descriptor %u", status, i);
      bench.apb_write(kRegIrqStatus, status);
      checker.check(bench.apb_read(kRegRingConsumer) == i + 1, "RING_CONSUMER after refused descriptor %u", i);
      checker.check((bench.apb_read(kRegFrameNumber) & 0xFFFF) == first + 1 + i, "FRAME_NUMBER after a refusal");
    }
    checker.check(bench.apb_read(kCountFramesSkipped) == 5, "frames-skipped counter differs from 5");

    // A bank named by the ring is locked, the other bank is not
    runner.push(runner.plan(0).desc);
    runner.push(runner.plan(1).desc);
    bench.apb_write(doppler_window_address(0, 3), 7, true);
    bench.apb_write(doppler_window_address(1, 3), 7);
    checker.check((bench.apb_read(doppler_window_address(1, 3)) & 0xFFFF) == 7, "bank 1 entry did not take a write");
    runner.push(runner.plan(2).desc);
    runner.set_irq_enable(kIrqEverything);
    runner.set_auto_irq(true);

    // Frame 0 in ingest, then frame 1 in ingest while frame 0 is in post
    runner.send(0, runner.cycle() + 10, first + 5);
    runner.run_for(200);
    runner.check_status(0x07F6, (1u << 1) | (1u << 4) | (2u << 8), "in ingest of frame 0 (buffer A)");
    const uint32_t open = bench.apb_read(kRegStatus) & 0x3000;
    checker.check(open == 0x1000 || open == 0x2000, "STATUS context bits 0x%04x with one frame in ingest", open);
    runner.run_until([&tracker] { return tracker.in_post(0); }, kFrameLimit, "post of frame 0");
    runner.send(1, runner.cycle() + 10, first + 6);
    runner.run_for(200);
    runner.check_status(0x07F6, (1u << 1) | (1u << 2) | (2u << 4) | (1u << 6) | (1u << 8),
                        "with frame 0 in post and frame 1 in ingest");

    // No buffer free: skipped with the ring untouched
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    checker.check(bench.apb_read(kRegRingConsumer) == 6, "RING_CONSUMER moved for a frame skipped without buffer");
    checker.check(bench.apb_read(kCountFramesSkipped) == 6, "frames-skipped counter differs from 6");
    runner.wait_done(0, kFrameLimit);
    runner.wait_done(1, kFrameLimit);

    // Frame 2 runs on with ENABLE cleared, which only stops frame_start from being accepted
    runner.send(2, runner.cycle() + 10, first + 8);
    runner.run_until([&tracker] { return tracker.started(2); }, kFrameLimit, "start of frame 2");
    bench.apb_write(kRegCtrl, 0);
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    checker.check((bench.apb_read(kRegFrameNumber) & 0xFFFF) == first + 8, "frame_start accepted with ENABLE 0");
    checker.check(bench.apb_read(kCountFramesSkipped) == 6, "frame_start with ENABLE 0 counted as skipped");
    runner.wait_done(2, kFrameLimit);
    runner.enable();

    // With the ring empty frame 2's descriptor repeats as frame 3, numbered on from frame 2 whatever EXPECTED_FRAME
    runner.set_expected_frame(0x1234);
    runner.send(3, runner.cycle() + 10, first + 9);
    runner.wait_done(3, kFrameLimit);
    checker.check(bench.apb_read(kRegRingConsumer) == 7, "RING_CONSUMER moved for a repeated descriptor");

    // Frame 4 takes its Doppler window from bank 1, a copy of bank 0, so the model's result stands
    const hr::Tables &tables = runner.tables();
    for (uint32_t d = 0; d < runner.plan(4).desc.doppler(); ++d) {
      bench.apb_write(doppler_window_address(1, d), static_cast<uint16_t>(tables.doppler_window[0][d]));
    }
    runner.plan(4).desc.bank_doppler_window = true;
    runner.push(runner.plan(4).desc);

    // Each table locks only the bank that the ring names
    const uint16_t window0 = doppler_window_address(0, 3);
    const uint16_t window1 = doppler_window_address(1, 3);
    bench.apb_write(window1, static_cast<uint16_t>(tables.doppler_window[0][3]), true);
    bench.apb_write(window0, static_cast<uint16_t>(tables.doppler_window[0][3]));
    bench.apb_write(range_window_address(0, 3), static_cast<uint16_t>(tables.range_window[0][3]), true);
    bench.apb_write(range_window_address(1, 3), 0x1234);

    // FRAME_DONE disabled: the status bit sets and the line stays low until it is enabled
    runner.set_auto_irq(false);
    runner.set_irq_enable(kIrqEverything & ~kIrqFrameDone);
    runner.send(4, runner.cycle() + 10, first + 10);
    runner.run_until([&tracker] { return tracker.done(4); }, kFrameLimit, "header response of frame 4");
    runner.run_for(20);
    checker.check(!bench.top().irq_frame_done && (bench.apb_read(kRegIrqStatus) & kIrqFrameDone) != 0,
                  "frame 4 done with FRAME_DONE disabled: line %d, IRQ_STATUS 0x%03x", bench.top().irq_frame_done,
                  bench.apb_read(kRegIrqStatus));
    runner.set_irq_enable(kIrqEverything);
    runner.run_for(1);
    checker.check(bench.top().irq_frame_done, "irq_frame_done low a cycle after FRAME_DONE was enabled");
    runner.set_auto_irq(true);
    runner.wait_done(4, kFrameLimit);
    runner.run_for(4);
    checker.check(!bench.top().irq_frame_done, "irq_frame_done high after the W1C of FRAME_DONE");
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    checker.check(bench.apb_read(kCountFramesSkipped) == 7, "frame after a descriptor without repeat not skipped");
    checker.check((bench.apb_read(kRegFrameNumber) & 0xFFFF) == first + 11, "FRAME_NUMBER after the last skip");

    // Nothing names a bank now
    bench.apb_write(range_window_address(0, 3), static_cast<uint16_t>(tables.range_window[0][3]));
    bench.apb_write(window1, static_cast<uint16_t>(tables.doppler_window[0][3]));
    runner.check_counters({0, 1, 2, 3, 4}, 7, false);
    runner.check_status(0xFFFFFFFF, 0, "after the last frame");

    // An abort with nothing in flight completes within the bound of its write
    runner.allow_irq(kIrqAbortDone);
    runner.begin_abort();
    runner.finish_abort(kAbortBound, false, false);
  });
  spec.frames = {small_frame(0), small_frame(1), small_frame(2), small_frame(3), small_frame(4)};
  spec.frames[2].desc.repeat = true;
  spec.frames[3].desc = spec.frames[2].desc;
  return spec;
}

// Random faults, backpressure, errors and descriptor changes, drawn from the case seed. The flow and the frame
// settings take seeds 10 s and 10 s + 1, so that the plain case keeps its seeds 2070 and 2071.
CaseSpec random_case(const std::string &name, uint64_t seed) {
  CaseSpec spec = control_case(name.c_str(), seed, 1'500'000, [](ControlRunner &runner) {
    // Each frame starts a random time after the previous one's last trigger, once a buffer is sure to be free
    hr_unit::Random random(10 * runner.spec().seed);
    configure(runner, 0x0900);
    uint64_t last = runner.cycle();
    for (uint32_t k = 0; k < runner.frames(); ++k) {
      if (k >= 2) runner.wait_done(k - 2, kFrameLimit);
      if (k >= 4) runner.push(runner.plan(k).desc);
      last = runner.send(k, std::max(runner.cycle() + 10, last + 30 + random.below(3000)), 0x0900 + k);
    }
    for (uint32_t k = 0; k < runner.frames(); ++k) runner.wait_done(k, kFrameLimit);
    std::vector<std::array<uint32_t, 4>> errors;
    for (uint32_t k = 0; k < runner.frames(); ++k) errors.push_back(runner.post_errors(k));
    finish_frames(runner, errors, true);
  });

  hr_unit::Random random(10 * seed + 1);
  const Fault kinds[] = {Fault::kCrc,  Fault::kShort,     Fault::kLong,     Fault::kDrop,
                         Fault::kDrop, Fault::kDuplicate, Fault::kBadStatus};
  for (uint32_t k = 0; k < 5; ++k) {
    FrameSpec frame;
    if (k % 2 == 0) {
      frame = small_frame(k);
    } else {
      frame.desc = make_descriptor(kControlFamily, 7, 48, {2, 0, 1}, 4, 4, k);
      frame.bank = 1;
      frame.trigger_period = 500;
    }
    const uint32_t chirps = frame.desc.chirps();
    const uint32_t count = static_cast<uint32_t>(random.below(4));
    for (uint32_t i = 0; i < count; ++i) {
      FaultSpec fault;
      fault.chirp = 1 + static_cast<uint32_t>(random.below(chirps - 3));
      fault.mmic = static_cast<uint32_t>(random.below(4));
      fault.fault = kinds[random.below(7)];
      const bool taken = std::any_of(frame.faults.begin(), frame.faults.end(), [&](const FaultSpec &other) {
        return other.chirp == fault.chirp && other.mmic == fault.mmic;
      });
      if (!taken) frame.faults.push_back(fault);
    }
    spec.frames.push_back(frame);
  }

  // Errors on the first two group-0 output writes, which return long before the statistics block is built
  ErrorRule rule;
  rule.write = true;
  rule.id = kIdDoppler;
  rule.low = spec.spare;
  rule.high = spec.spare + 0x10'0000;
  rule.count = 2;
  spec.errors.push_back(rule);
  spec.memory.read_latency = 16 + static_cast<uint32_t>(random.below(128));
  spec.memory.write_latency = 16 + static_cast<uint32_t>(random.below(128));
  spec.memory.aw_ready = 0.5 + 0.5 * static_cast<double>(random.below(100)) / 100.0;
  spec.memory.w_grant = 0.5 + 0.5 * static_cast<double>(random.below(100)) / 100.0;
  spec.memory.b_offer = 0.5 + 0.5 * static_cast<double>(random.below(100)) / 100.0;
  spec.memory.ar_ready = 0.5 + 0.5 * static_cast<double>(random.below(100)) / 100.0;
  spec.memory.r_grant = 0.5 + 0.5 * static_cast<double>(random.below(100)) / 100.0;
  spec.memory.reorder = true;
  for (uint32_t port = 0; port < 4; ++port) spec.skew[port] = static_cast<uint32_t>(random.below(120));
  spec.jitter = 20;
  spec.link.stall = 0.1;
  spec.link.stall_max = 6;
  return spec;
}

// Reduced build: descriptors that only the full build takes are refused, then a frame at its largest N, K, T, A, C
CaseSpec reduced() {
  CaseSpec spec = control_case(
      "reduced", 208, 600'000,
      [](ControlRunner &runner) {
        Bench &bench = runner.bench();
        hr_unit::Checker &checker = runner.checker();
        runner.start(0x0300, kIrqEverything & ~kIrqDescRefused);
        runner.allow_irq(kIrqDescRefused);
        runner.write_tables(0);
        runner.enable();

        // One descriptor per limit of the build
        const hr::Descriptor &base = runner.plan(0).desc;
        std::vector<hr::Descriptor> refused(6, base);
        refused[0].tx_count = 5;
        refused[1].log2_doppler = 7;
        refused[1].kept_bins = 32;
        refused[2].log2_samples = 9;
        refused[3].kept_bins = 144;
        refused[4].log2_azimuth = 7;
        refused[5].list_capacity = 1025;
        uint32_t number = 0x0300;
        for (size_t i = 0; i < refused.size(); ++i) {
          checker.check(hr::descriptor_valid(refused[i], hr::Limits{}) &&
                            !hr::descriptor_valid(refused[i], reduced_limits()),
                        "descriptor %zu is not one that only the full build takes", i);
          runner.push(refused[i]);
          runner.pulse_frame_start(runner.cycle() + 2);
          runner.run_for(40);
          const uint32_t status = bench.apb_read(kRegIrqStatus);
          checker.check(status == kIrqDescRefused, "IRQ_STATUS 0x%03x after reduced-build refusal %zu", status, i);
          bench.apb_write(kRegIrqStatus, status);
          ++number;
        }
        checker.check(bench.apb_read(kCountFramesSkipped) == refused.size(), "frames-skipped counter after refusals");
        runner.push(runner.plan(0).desc);
        runner.send(0, runner.cycle() + 10, number);
        runner.wait_done(0, kFrameLimit);
        runner.check_stats(0, {0, 0, 0, 0});
        runner.check_counters({0}, static_cast<uint32_t>(refused.size()), true);
      },
      reduced_limits());
  FrameSpec frame;
  frame.desc = make_descriptor(kControlFamily, 8, 128, {0, 1, 2, 3}, 4, 6, 0);
  frame.desc.list_capacity = 1024;
  frame.trigger_period = 320;
  spec.frames = {frame};
  spec.memory.read_latency = 40;
  spec.memory.write_latency = 40;
  spec.memory.reorder = true;
  return spec;
}

// Reset in mid-traffic, then an access on every interface in the first cycle after reset
CaseSpec reset_traffic() {
  CaseSpec spec = control_case("reset-traffic", 209, 600'000, [](ControlRunner &runner) {
    Bench &bench = runner.bench();
    hr_unit::Checker &checker = runner.checker();
    FrameTracker &tracker = bench.tracker();
    configure(runner, 0x0500);
    const uint64_t last = runner.send(0, runner.cycle() + 50, 0x0500);
    runner.send(1, last + 100, 0x0501);

    // The first frame leaves arrival-log entries, which the reset must clear
    runner.run_until([&tracker] { return tracker.in_post(0); }, kFrameLimit, "post of frame 0");
    const uint32_t arrival_pointer = bench.apb_read(0x0514);
    checker.check(arrival_pointer != 0, "arrival-log pointer of port 1 is 0 once frame 0 is in post");
    const bool traffic = runner.run_until(
        [&] {
          bool fragment = false;
          for (uint32_t port = 0; port < 4; ++port) fragment = fragment || bench.mmic(port).mid_fragment();
          return tracker.in_post(0) && tracker.started(1) && bench.memory().outstanding_reads() >= 4 &&
                 runner.write_burst_partial() && fragment;
        },
        kFrameLimit, "post reads, a half-sent W burst and a fragment in flight at once");
    if (!traffic) return;
    runner.reset_block(4);

    // First cycle after reset: a fragment, an APB read, a frame_start and a memory ready on every channel
    bench.memory().configure(MemoryConfig{});
    runner.pulse_frame_start(runner.cycle());
    for (uint32_t port = 0; port < 4; ++port) {
      FragmentOrder order;
      order.scene = &runner.plan(2).scene;
      order.frame_number = 0;
      order.chirp = 0;
      order.release_cycle = runner.cycle();
      bench.mmic(port).queue(order);
    }
    const uint64_t released = runner.cycle();
    const uint32_t id = bench.apb_read(kRegId);
    const uint64_t apb_cycles = runner.cycle() - released;
    checker.check(id == 0x48525350, "ID read in the first cycle after reset gave 0x%08x", id);
    checker.check(apb_cycles >= 3, "APB access issued in the first cycle after reset completed after %llu cycles, "
                  "before the synchronized reset was released", static_cast<ull>(apb_cycles));
    runner.run_for(300);
    checker.progress("first-cycle APB read completed after %llu cycles, tready first high at sample %llu",
                     static_cast<ull>(apb_cycles), static_cast<ull>(bench.ready_delay()));
    checker.check(bench.ready_delay() >= 3 && bench.ready_delay() <= 4,
                  "tready of every port first high at sample %llu after reset, expected 3 or 4",
                  static_cast<ull>(bench.ready_delay()));

    // Registers at their reset values, the stray fragment counted as a bad header on each port
    const std::pair<uint16_t, uint32_t> values[] = {
        {kRegCtrl, 0},         {kRegStatus, 1},           {kRegIrqEnable, 0},     {kRegExpectedFrame, 0},
        {kRegStatusMask, 0xFF}, {kRegCubeA, 0},           {kRegCubeA + 4, 0},     {kRegCubeB, 0},
        {kRegSpare, 0},        {kRegWriteWeights, 0x406}, {kRegReadWeights, 0x101}, {kRegReserved, 14},
        {kRegRingProducer, 0}, {kRegRingConsumer, 0},     {kRegFrameNumber, 0},   {kRegRawStatus, 0},
        {kRegSkewShift, 4},    {kRegIrqStatus, kIrqIngressError},
    };
    for (const auto &[address, value] : values) {
      const uint32_t got = bench.apb_read(address);
      checker.check(got == value, "register 0x%04x is 0x%08x after reset, expected 0x%08x", address, got, value);
    }
    for (uint16_t address = kCountFirst; address <= kCountLast; address += 4) {
      const bool bad_header = address >= kCountBadHeader && address < kCountBadHeader + 16;
      const uint32_t got = bench.apb_read(address);
      checker.check(got == (bad_header ? 1u : 0u), "counter 0x%04x is %u after reset and one stray fragment", address,
                    got);
    }
    bench.apb_write(kRegIrqStatus, kIrqIngressError);
    check_observe_cleared(bench, checker, "after reset");

    // Tables are undefined after reset, so everything is written again before the next frame
    runner.set_expected_frame(0x0600);
    const uint64_t bases[3] = {0x1'0000'0000, 0x1'0400'0000, 0x1'0800'0000};
    const uint16_t registers[3] = {kRegCubeA, kRegCubeB, kRegSpare};
    for (int i = 0; i < 3; ++i) {
      bench.apb_write(registers[i], static_cast<uint32_t>(bases[i]) & 0xFFFFF000u);
      bench.apb_write(registers[i] + 4, static_cast<uint32_t>(bases[i] >> 32) & 0xFF);
    }
    runner.set_irq_enable(kIrqEverything);
    runner.write_tables(0);

    // Reset forgot frame 1's descriptor, which repeats, so a frame_start with the ring empty is skipped
    runner.enable();
    runner.allow_irq(kIrqFrameSkipped);
    runner.pulse_frame_start(runner.cycle() + 2);
    runner.run_for(40);
    const uint32_t skip_status = bench.apb_read(kRegIrqStatus);
    checker.check((skip_status & kIrqFrameSkipped) != 0, "frame_start with the ring empty after reset not skipped");
    bench.apb_write(kRegIrqStatus, skip_status);

    runner.push(runner.plan(2).desc);
    runner.send(2, runner.cycle() + 10, 0x0601);
    runner.wait_done(2, kFrameLimit);
    runner.check_stats(2, {0, 0, 0, 0});
    runner.check_counters({2}, 1, false);
  });
  spec.frames = {small_frame(0), small_frame(1), small_frame(2)};
  spec.frames[1].desc.repeat = true;
  spec.memory = busy_memory();
  spec.skew = {0, 20, 40, 60};
  return spec;
}

// Abort cases: frame 0 (and frame 1) aborted, a frame_start with the ring empty, then a clean frame

void abort_flow(ControlRunner &runner, bool overlap, bool in_post) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  const uint32_t clean = overlap ? 2 : 1;
  runner.start(0x0700, kIrqEverything);
  runner.allow_irq(kIrqAbortDone | kIrqFrameSkipped | kIrqIngressError);
  runner.write_tables(0);

  // The aborted descriptors repeat, and two more wait in the ring
  for (uint32_t k = 0; k < clean; ++k) {
    hr::Descriptor desc = runner.plan(k).desc;
    desc.repeat = true;
    runner.push(desc);
  }
  runner.push(runner.plan(clean).desc);
  runner.push(runner.plan(clean).desc);
  runner.enable();
  const uint64_t last = runner.send(0, runner.cycle() + 50, 0x0700);
  if (overlap) runner.send(1, last + 200, 0x0701);

  const auto fragment = [&bench] {
    bool any = false;
    for (uint32_t port = 0; port < 4; ++port) any = any || bench.mmic(port).mid_fragment();
    return any;
  };
  const auto ready = [&] {
    const bool reads = bench.memory().outstanding_reads() > 0;
    if (overlap) return tracker.in_post(0) && tracker.started(1) && fragment() && reads;
    if (in_post) return tracker.in_post(0) && reads;
    return bench.memory().write_beats() > 200 && fragment() && bench.memory().outstanding_writes() > 0;
  };
  if (!runner.run_until(ready, kFrameLimit, "the abort point")) return;

  // In post alone, the abort starts while a tile read that will answer SLVERR is outstanding
  if (in_post && !overlap) {
    runner.snapshot();
    ErrorRule rule;
    rule.write = false;
    rule.id = kIdDoppler;
    rule.low = 0;
    rule.high = ~0ull;
    bench.memory().add_error(rule);
    runner.run_until([&bench] { return bench.memory().error_responses() > 0; }, 5000, "an erroring tile read");
  }
  runner.begin_abort();
  runner.finish_abort(kAbortBound, true, true);
  const uint32_t errors = bench.apb_read(kCountMemoryErrors);
  checker.check(errors == bench.memory().error_responses(), "memory-error counter %u after the abort, %llu given",
                errors, static_cast<ull>(bench.memory().error_responses()));

  // The abort forgot the last loaded descriptor, so an empty ring skips the frame
  runner.set_expected_frame(0x0800);
  runner.pulse_frame_start(runner.cycle() + 2);
  runner.run_for(40);
  checker.check((bench.apb_read(kRegIrqStatus) & kIrqFrameSkipped) != 0, "frame after the abort not skipped");
  checker.check((bench.apb_read(kRegFrameNumber) & 0xFFFF) == 0x0800, "skipped frame after the abort is not 0x0800");
  runner.check_status(kStatusAbortDone, 0, "after a frame_start accepted after the abort");

  // Run a clean frame
  runner.push(runner.plan(clean).desc);
  runner.send(clean, runner.cycle() + 10, 0x0801);
  runner.wait_done(clean, kFrameLimit);
  runner.check_stats(clean, {0, 0, 0, 0});
  checker.check(bench.apb_read(kCountFramesDone) == 1, "frames-done counter differs from 1");
  runner.check_status(0xFFFFFFFF, 0, "after the clean frame");
  if (clean + 1 == runner.frames()) return;

  // Abort with the next frame's header outstanding, so its response arrives during the abort and finishes nothing
  const uint32_t last_frame = clean + 1;
  const uint64_t header = runner.plan(last_frame).desc.list_address;
  runner.push(runner.plan(last_frame).desc);
  runner.send(last_frame, runner.cycle() + 10, 0x0802);
  runner.run_until([&tracker, last_frame] { return tracker.in_post(last_frame); }, kFrameLimit, "post of the frame");
  runner.snapshot();
  runner.run_until([&runner, header] { return runner.writes_at(header) > 0; }, kFrameLimit, "the header write");
  runner.begin_abort();
  checker.check(bench.memory().outstanding_writes() > 0, "the header was answered before the abort was written");
  runner.finish_abort(kAbortBound, false, false);
}

// Aborts in the later post phases, some with an ingest context open on a descriptor of extreme sizes

enum class PostPoint { kLastOutput, kLastGather, kStatistics };

struct AbortPoint {
  PostPoint point;
  int extreme;
};

// Descriptors at the size corners that no frame of make test runs: N 1,024 with K 16 and 12 TX at D 64, N 512
// with K 16 at D 256, and K 512 at D 64
std::vector<hr::Descriptor> extreme_descriptors() {
  return {
      make_descriptor(kControlFamily, 10, 16, tx_slots(12), 6, 4, 8),
      make_descriptor(kControlFamily, 9, 16, tx_slots(4), 8, 4, 9),
      make_descriptor(kControlFamily, 9, 512, tx_slots(1), 6, 4, 10),
  };
}

// Write CTRL.ABORT so that its PREADY comes `lag` cycles after the header's write response of frame `index`. The
// frame is done at that response, so it must finish with FRAME_DONE and the abort must find nothing in flight.
void abort_after_header(ControlRunner &runner, uint32_t index, uint64_t lag, uint32_t next_number) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  const uint32_t done_before = bench.apb_read(kCountFramesDone);

  // Time a register write, which takes as long as the CTRL write
  const uint64_t before = runner.cycle();
  bench.apb_write(kRegExpectedFrame, next_number);
  const uint64_t duration = runner.cycle() - before;

  // Find the cycle of the header's response once its beats are in
  const uint64_t header = runner.plan(index).desc.list_address;
  if (!runner.run_until([&] { return runner.writes_at(header) > 0 && bench.memory().response_cycle(kIdReport) != 0; },
                        kFrameLimit, "the header write")) {
    return;
  }
  const uint64_t response = bench.memory().response_cycle(kIdReport);
  const uint64_t start = response + lag + 1 - duration;
  if (!checker.check(start >= runner.cycle(), "header response at cycle %llu too soon for the CTRL write",
                     static_cast<ull>(response))) {
    return;
  }
  while (runner.cycle() < start) bench.tick();
  bench.apb_write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  const uint64_t written = runner.cycle() - 1;
  checker.progress("header answered at cycle %llu, CTRL.ABORT written at cycle %llu", static_cast<ull>(response),
                   static_cast<ull>(written));
  checker.check(tracker.done(index) && tracker.header_cycle(index) == response,
                "frame %u: header answered at cycle %llu, expected %llu", index,
                static_cast<ull>(tracker.header_cycle(index)), static_cast<ull>(response));

  // Check the abort bound, and that the frame counts as done
  runner.run_until([&bench] { return (bench.apb_read(kRegStatus) & kStatusAbortDone) != 0; }, 20'000,
                   "ABORT_DONE in STATUS");
  const uint64_t after = runner.cycle() - std::max(written, response);
  checker.progress("ABORT_DONE read %llu cycles after the abort write", static_cast<ull>(after));
  checker.check(after <= kAbortBound + 8, "ABORT_DONE %llu cycles after the abort write, bound %llu",
                static_cast<ull>(after), static_cast<ull>(kAbortBound));
  if (!runner.wait_done(index, 4000)) runner.drop_flight(index);
  const uint32_t done = bench.apb_read(kCountFramesDone);
  checker.check(done == done_before + 1, "frames-done counter %u, expected %u with frame %u done", done,
                done_before + 1, index);
  runner.check_stats(index, {0, 0, 0, 0});
  bench.apb_write(kRegIrqStatus, kIrqAbortDone);
}

// Aborts four cycles after the header's write response, without and with an ingest context open, then a clean
// frame
void abort_after_header_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  runner.start(0x0D00, kIrqEverything);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();

  uint32_t number = 0x0D00;
  for (uint32_t index = 0; index < 2; ++index) {
    runner.set_expected_frame(number);
    runner.push(runner.plan(index).desc);
    if (index == 1) runner.push(runner.plan(2).desc);
    runner.send(index, runner.cycle() + 10, number);
    if (!runner.run_until([&tracker, index] { return tracker.in_post(index); }, kFrameLimit, "post of the frame")) {
      return;
    }

    // Open an ingest context that takes no fragments
    if (index == 1) {
      runner.pulse_frame_start(runner.cycle() + 2);
      runner.run_for(20);
      checker.check((bench.apb_read(kRegStatus) & 0x3000) != 0, "no ingest context open for the second frame_start");
    }
    number += 0x10;
    abort_after_header(runner, index, 4, number);
  }

  // Run a clean frame
  runner.push(runner.plan(2).desc);
  runner.send(2, runner.cycle() + 10, number);
  runner.wait_done(2, kFrameLimit);
  runner.check_stats(2, {0, 0, 0, 0});
  runner.check_status(0xFFFFFFFF, 0, "after the clean frame");
}

// Write CTRL.ABORT so that its PREADY comes exactly `lag` cycles after the header's write response of frame
// `index`, lag 0 being the cycle of the response. The frame is done at that response, so FRAME_DONE, its list
// overflow and the frames-done count must be in place when ABORT_DONE is first seen.
void abort_in_window(ControlRunner &runner, uint32_t index, uint64_t lag, uint32_t next_number) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  const FramePlan &plan = runner.plan(index);
  const uint32_t done_before = bench.apb_read(kCountFramesDone);

  // Time a register write, which takes as long as the CTRL write
  const uint64_t before = runner.cycle();
  bench.apb_write(kRegExpectedFrame, next_number);
  const uint64_t duration = runner.cycle() - before;

  // Find the cycle of the header's response once its beats are in
  const uint64_t header = plan.desc.list_address;
  if (!runner.run_until([&] { return runner.writes_at(header) > 0 && bench.memory().response_cycle(kIdReport) != 0; },
                        kFrameLimit, "the header write")) {
    return;
  }
  const uint64_t response = bench.memory().response_cycle(kIdReport);
  const uint64_t start = response + lag + 1 - duration;
  if (!checker.check(start >= runner.cycle(), "header response at cycle %llu too soon for the CTRL write",
                     static_cast<ull>(response))) {
    return;
  }
  while (runner.cycle() < start) bench.tick();
  bench.apb_write(kRegCtrl, kCtrlEnable | kCtrlAbort);
  const uint64_t written = runner.cycle() - 1;
  checker.progress("frame %u: header answered at cycle %llu, CTRL.ABORT completed at cycle %llu, lag %llu", index,
                   static_cast<ull>(bench.tracker().header_cycle(index)), static_cast<ull>(written),
                   static_cast<ull>(lag));
  checker.check(bench.tracker().done(index) && bench.tracker().header_cycle(index) == response,
                "frame %u: header answered at cycle %llu, expected %llu", index,
                static_cast<ull>(bench.tracker().header_cycle(index)), static_cast<ull>(response));
  checker.check(written == response + lag, "frame %u: CTRL.ABORT completed %lld cycles after the header response, "
                                           "the case needs %llu",
                index, static_cast<long long>(written - response), static_cast<ull>(lag));

  // Poll IRQ_STATUS without clearing it until ABORT_DONE
  uint32_t status = 0;
  const uint64_t limit = runner.cycle() + 20'000;
  while (runner.cycle() < limit) {
    status = bench.apb_read(kRegIrqStatus);
    if (status & kIrqAbortDone) break;
  }
  const uint64_t after = runner.cycle() - std::max(written, response);
  checker.progress("frame %u: ABORT_DONE read %llu cycles after the abort write, IRQ_STATUS 0x%03x", index,
                   static_cast<ull>(after), status);
  if (!checker.check((status & kIrqAbortDone) != 0, "frame %u: no ABORT_DONE within 20,000 cycles", index)) return;
  checker.check(after <= kAbortBound + 8, "ABORT_DONE %llu cycles after the abort write, bound %llu",
                static_cast<ull>(after), static_cast<ull>(kAbortBound));
  const uint32_t expected = plan.expected_irq(false);
  checker.check((status & expected) == expected,
                "frame %u: IRQ_STATUS 0x%03x at ABORT_DONE lacks the frame's bits 0x%03x", index, status,
                expected & ~status);
  const uint32_t done = bench.apb_read(kCountFramesDone);
  checker.check(done == done_before + 1, "frames-done counter %u at ABORT_DONE, expected %u with frame %u done", done,
                done_before + 1, index);

  // The header in DRAM, word by word as the model gives it
  const std::array<uint32_t, 16> want = plan.expected_header(false);
  std::vector<uint8_t> bytes(64);
  bench.memory().read(header, bytes.data(), bytes.size());
  for (uint32_t word = 0; word < 16; ++word) {
    const uint32_t got = uint32_t{bytes[4 * word]} | uint32_t{bytes[4 * word + 1]} << 8 |
                         uint32_t{bytes[4 * word + 2]} << 16 | uint32_t{bytes[4 * word + 3]} << 24;
    checker.check(got == want[word], "frame %u: header word %u is 0x%08x, model 0x%08x", index, word, got,
                  want[word]);
  }

  // Take the frame-done interrupt, then clear ABORT_DONE
  if (!runner.wait_done(index, 4000)) runner.drop_flight(index);
  runner.check_stats(index, {0, 0, 0, 0});
  bench.apb_write(kRegIrqStatus, kIrqAbortDone);
}

// Frames that drop records, each ended by an abort whose CTRL write completes 0 to 3 cycles after the header's
// write response, then a clean frame
void abort_window_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  const uint32_t lags = 4;
  for (uint32_t index = 0; index < lags; ++index) {
    const hr::ReportResult &report = runner.plan(index).report;
    checker.check(report.dropped > 0, "frame %u: the model drops no record, so LIST_OVERFLOW is not exercised",
                  index);
  }
  runner.start(0x0E00, kIrqEverything);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();

  uint32_t number = 0x0E00;
  for (uint32_t index = 0; index < lags; ++index) {
    runner.set_expected_frame(number);
    runner.push(runner.plan(index).desc);
    runner.send(index, runner.cycle() + 10, number);
    if (!runner.run_until([&tracker, index] { return tracker.in_post(index); }, kFrameLimit, "post of the frame")) {
      return;
    }
    number += 0x10;
    abort_in_window(runner, index, index, number);
  }

  // Run a clean frame
  runner.push(runner.plan(lags).desc);
  runner.send(lags, runner.cycle() + 10, number);
  runner.wait_done(lags, kFrameLimit);
  runner.check_stats(lags, {0, 0, 0, 0});
  runner.check_counters({0, 1, 2, 3, 4}, 0, true);
  runner.check_status(0xFFFFFFFF, 0, "after the clean frame");
}

void abort_phases_flow(ControlRunner &runner) {
  Bench &bench = runner.bench();
  hr_unit::Checker &checker = runner.checker();
  FrameTracker &tracker = bench.tracker();
  runner.start(0x0B00, kIrqEverything);
  runner.allow_irq(kIrqAbortDone);
  runner.write_tables(0);
  runner.enable();

  const std::vector<hr::Descriptor> extremes = extreme_descriptors();
  for (const hr::Descriptor &desc : extremes) {
    checker.check(hr::descriptor_valid(desc, hr::Limits{}), "descriptor N=%u K=%u T=%u D=%u breaks a limit",
                  desc.samples(), desc.kept_bins, desc.tx_count, desc.doppler());
  }

  const AbortPoint points[] = {{PostPoint::kLastOutput, -1}, {PostPoint::kLastOutput, 0},
                               {PostPoint::kLastGather, -1}, {PostPoint::kLastGather, 1},
                               {PostPoint::kStatistics, 2}};
  const char *names[] = {"at the last output write", "at the last gather read", "at the statistics block write"};
  uint32_t number = 0x0B00;
  uint32_t index = 0;
  for (const AbortPoint &point : points) {
    const FramePlan &plan = runner.plan(index);
    const uint64_t output_beats = uint64_t{plan.desc.kept_bins} * plan.desc.channels() * plan.desc.doppler() / 8;
    const uint64_t output_before = runner.beats_issued(kIdDoppler);
    const uint64_t gathers_before = runner.reads_issued(kIdAngle);
    const uint64_t statistics = plan.desc.list_address + plan.stats_offset();

    // Run the frame into post, and open a context for the extreme descriptor there
    runner.set_expected_frame(number);
    runner.push(plan.desc);
    if (point.extreme >= 0) runner.push(extremes[point.extreme]);
    runner.send(index, runner.cycle() + 10, number);
    if (!runner.run_until([&tracker, index] { return tracker.in_post(index); }, kFrameLimit, "post of the frame")) {
      return;
    }
    if (point.extreme >= 0) {
      runner.pulse_frame_start(runner.cycle() + 2);
      runner.run_for(20);
      runner.check_status(0x00F0, (2u << 4) | (1u << 6), "with the extreme descriptor loaded into buffer B");
      checker.check((bench.apb_read(kRegStatus) & 0x3000) != 0, "no ingest context open for the extreme descriptor");
    }
    checker.progress("abort %u %s, %s", index, names[static_cast<int>(point.point)],
                     point.extreme >= 0 ? "an ingest context open" : "no ingest context open");
    number += 0x10;

    // Wait for the point in the post stage, seen at the memory port, with the counters read beforehand. The first
    // two frames carry enough detections that CFAR still waits for the angle engine at the last output write.
    runner.snapshot();
    bool reached = false;
    if (point.point == PostPoint::kLastOutput) {
      reached = runner.run_until([&] { return runner.beats_issued(kIdDoppler) - output_before >= output_beats; },
                                 kFrameLimit, "the last output write");
    } else if (point.point == PostPoint::kLastGather) {
      const uint64_t gathers = plan.forwarded.size();
      reached = runner.run_until([&] { return runner.reads_issued(kIdAngle) - gathers_before >= gathers; },
                                 kFrameLimit, "the last gather read");
    } else {
      reached = runner.run_until([&] { return runner.writes_at(statistics) > 0; }, kFrameLimit,
                                 "the statistics block write");
    }
    if (!reached) return;
    checker.check(!tracker.done(index), "frame %u done before its abort", index);
    runner.begin_abort();
    runner.finish_abort(kAbortBound, false, false);
    ++index;
  }

  // Run a clean frame after the last abort
  runner.set_expected_frame(number);
  runner.push(runner.plan(index).desc);
  runner.send(index, runner.cycle() + 10, number);
  runner.wait_done(index, kFrameLimit);
  runner.check_stats(index, {0, 0, 0, 0});
  checker.check(bench.apb_read(kCountFramesDone) == 1, "frames-done counter differs from 1");
  checker.check(bench.apb_read(kCountMemoryErrors) == 0, "memory-error counter differs from 0");
  runner.check_status(0xFFFFFFFF, 0, "after the clean frame");
}

// Seed of a case named random-<seed>, from 1 to 999,999
bool random_seed(const std::string &name, uint64_t *seed) {
  const std::string prefix = "random-";
  if (name.size() <= prefix.size() || name.compare(0, prefix.size(), prefix) != 0) return false;
  const std::string digits = name.substr(prefix.size());
  if (digits.size() > 6 || !std::all_of(digits.begin(), digits.end(), ::isdigit)) return false;
  *seed = std::stoull(digits);
  return *seed > 0;
}

CaseSpec abort_case(const char *name, uint64_t seed, Flow flow, uint32_t frames) {
  CaseSpec spec = control_case(name, seed, 600'000, flow);
  for (uint32_t k = 0; k < frames; ++k) spec.frames.push_back(small_frame(k));
  spec.memory = busy_memory();
  spec.skew = {0, 20, 40, 60};
  return spec;
}

}  // namespace

std::vector<std::string> control_case_names() {
  return {"abort-ingest", "abort-post",    "abort-overlap", "reset-traffic", "chirp-gap", "stalled-mmic",
          "desc-change",  "list-overflow", "write-error",   "seq-regs",      "random",    "reduced",
          "random-<seed>", "write-error-decerr", "raw-error", "response-errors", "abort-phases",
          "abort-after-header", "mem-throttle", "abort-window"};
}

bool find_control_case(const std::string &name, CaseSpec *spec) {
  uint64_t seed = 0;
  if (name == "abort-ingest") {
    *spec = abort_case("abort-ingest", 210, [](ControlRunner &runner) { abort_flow(runner, false, false); }, 2);
  } else if (name == "abort-post") {
    *spec = abort_case("abort-post", 211, [](ControlRunner &runner) { abort_flow(runner, false, true); }, 3);
  } else if (name == "abort-overlap") {
    *spec = abort_case("abort-overlap", 212, [](ControlRunner &runner) { abort_flow(runner, true, true); }, 3);
  } else if (name == "abort-phases") {
    *spec = abort_case("abort-phases", 216, abort_phases_flow, 6);
    spec->memory = MemoryConfig{};
    spec->skew = {};
    spec->min_detections = 4;
  } else if (name == "abort-after-header") {
    *spec = abort_case("abort-after-header", 218, abort_after_header_flow, 3);
    spec->memory = MemoryConfig{};
    spec->skew = {};
  } else if (name == "abort-window") {
    *spec = abort_case("abort-window", 219, abort_window_flow, 5);
    spec->memory = MemoryConfig{};
    spec->skew = {};
    for (uint32_t k = 0; k < 4; ++k) spec->frames[k].desc.list_capacity = 5;
  } else if (name == "reset-traffic") {
    *spec = reset_traffic();
  } else if (name == "chirp-gap") {
    *spec = chirp_gap();
  } else if (name == "stalled-mmic") {
    *spec = stalled_mmic();
  } else if (name == "desc-change") {
    *spec = desc_change();
  } else if (name == "list-overflow") {
    *spec = list_overflow();
  } else if (name == "write-error") {
    *spec = write_error("write-error", 205, write_error_flow<kRespSlverr>);
  } else if (name == "write-error-decerr") {
    *spec = write_error("write-error-decerr", 214, write_error_flow<kRespDecerr>);
  } else if (name == "raw-error") {
    *spec = raw_error();
  } else if (name == "response-errors") {
    *spec = response_errors();
  } else if (name == "mem-throttle") {
    *spec = mem_throttle();
  } else if (name == "seq-regs") {
    *spec = seq_regs();
  } else if (name == "random") {
    *spec = random_case(name, 207);
  } else if (random_seed(name, &seed)) {
    *spec = random_case(name, seed);
  } else if (name == "reduced") {
    *spec = reduced();
  } else {
    return false;
  }
  return true;
}

}  // namespace top_tb

// Top-level bench around hr_top
#include "top_bench.h"

#include <cstdlib>

namespace top_tb {

namespace {

// Set once the flops of the units hold their reset, which tb_reset_probe.sv reports
bool reset_reached = false;

}  // namespace

}  // namespace top_tb

// Note that the flops of the units took the reset
extern "C" void tb_reset_reached() { top_tb::reset_reached = true; }

namespace top_tb {

Bench::Bench(hr_unit::Checker &checker, hr_unit::Random &random, VerilatedContext *context)
    : checker_(checker),
      top_(new Vtb(context)),
      apb_(random),
      memory_(checker, random),
      tracker_(checker, memory_),
      write_rules_(checker) {
  for (uint32_t port = 0; port < 4; ++port) mmics_[port].reset(new MmicDriver(port, random));
  tracker_.set_ports({mmics_[0].get(), mmics_[1].get(), mmics_[2].get(), mmics_[3].get()});
  pins_[0] = {&top_->s0_axis_tdata, &top_->s0_axis_tvalid, &top_->s0_axis_tready, &top_->s0_axis_tlast};
  pins_[1] = {&top_->s1_axis_tdata, &top_->s1_axis_tvalid, &top_->s1_axis_tready, &top_->s1_axis_tlast};
  pins_[2] = {&top_->s2_axis_tdata, &top_->s2_axis_tvalid, &top_->s2_axis_tready, &top_->s2_axis_tlast};
  pins_[3] = {&top_->s3_axis_tdata, &top_->s3_axis_tvalid, &top_->s3_axis_tready, &top_->s3_axis_tlast};
  memory_.set_observer(&tracker_);
  memory_.add_watcher(&write_rules_);
  top_->clk = 0;
  top_->rst_n = 0;
  reset_reached = false;
}

Bench::~Bench() { top_->final(); }

void Bench::check_reset_outputs() {
  const Vtb &top = *top_;
  const bool quiet = !top.s0_axis_tready && !top.s1_axis_tready && !top.s2_axis_tready && !top.s3_axis_tready &&
                     !top.pready && !top.m_axi_awvalid && !top.m_axi_wvalid && !top.m_axi_arvalid &&
                     !top.m_axi_rready && !top.m_axi_bready && !top.irq_frame_done && !top.irq_error;
  checker_.check(quiet, "cycle %llu: a handshake output or interrupt is high while rst_n is low",
                 static_cast<unsigned long long>(cycle_));
}

void Bench::tick() {
  // Drive this cycle's inputs
  apb_.drive(*top_);
  for (const PulseEvent &event : timing_.drive(*top_, cycle_)) {
    if (pulse_handler_) pulse_handler_(event, cycle_);
  }
  for (uint32_t port = 0; port < 4; ++port) mmics_[port]->drive(pins_[port], cycle_);
  memory_.drive(*top_, cycle_);
  top_->clk = 0;
  top_->eval();

  // Take the handshakes of the coming edge once the flops of the units hold their reset
  if (reset_reached) sample();

  top_->clk = 1;
  top_->eval();
  ++cycle_;
  checker_.count_cycle();

  // An edge with rst_n low resets the flops in any case, also in a build without the reset probe
  if (!top_->rst_n) reset_reached = true;
}

void Bench::sample() {
  if (!top_->rst_n) check_reset_outputs();
  if (top_->rst_n && !ready_seen_ && top_->s0_axis_tready && top_->s1_axis_tready && top_->s2_axis_tready &&
      top_->s3_axis_tready) {
    ready_seen_ = true;
    ready_delay_ = cycle_ - release_cycle_ + 1;
  }
  if (top_->rst_n && ready_seen_) {
    for (uint32_t port = 0; port < 4; ++port) tready_low_[port] += *pins_[port].tready ? 0 : 1;
  }
  apb_.sample(*top_);
  for (uint32_t port = 0; port < 4; ++port) mmics_[port]->sample(pins_[port], cycle_);
  memory_.sample(*top_, cycle_);
  write_rules_.sample(*top_);
  if (cycle_handler_) cycle_handler_(cycle_);
}

void Bench::reset(uint32_t cycles) {
  // Lower rst_n from high, because a two-state simulator sees no assertion in a signal that starts low
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  apb_.reset();
  memory_.reset();
  write_rules_.reset();
  for (auto &mmic : mmics_) mmic->reset();
  for (uint32_t i = 0; i < cycles; ++i) tick();
  top_->rst_n = 1;
  release_cycle_ = cycle_;
  ready_seen_ = false;
}

void Bench::apb_wait(const char *kind, uint16_t address) {
  const uint64_t limit = cycle_ + apb_timeout_;
  while (apb_.busy() && cycle_ < limit) tick();
  if (!apb_.busy()) return;
  checker_.check(false, "APB %s of 0x%04x got no PREADY in %llu cycles", kind, address,
                 static_cast<unsigned long long>(apb_timeout_));
  std::fflush(stdout);
  std::exit(checker_.finish());
}

uint32_t Bench::apb_read(uint16_t address, bool expect_error) {
  apb_.start(false, address, 0, 0);
  apb_wait("read", address);
  checker_.check(apb_.error() == expect_error, "APB read of 0x%04x: PSLVERR %d, expected %d", address, apb_.error(),
                 expect_error);
  return apb_.read_data();
}

uint32_t Bench::apb_read_response(uint16_t address, bool *error) {
  apb_.start(false, address, 0, 0);
  apb_wait("read", address);
  *error = apb_.error();
  return apb_.read_data();
}

void Bench::apb_write(uint16_t address, uint32_t data, bool expect_error, uint8_t strobe) {
  apb_.start(true, address, data, strobe);
  apb_wait("write", address);
  checker_.check(apb_.error() == expect_error, "APB write of 0x%08x to 0x%04x: PSLVERR %d, expected %d", data, address,
                 apb_.error(), expect_error);

  // Follow MEM_RESERVED for the write-slot rule
  constexpr uint16_t kMemReserved = 0x0040;
  if (address == kMemReserved && !apb_.error() && (strobe & 1)) write_rules_.set_ingest_slots(data & 0x3F);
}

}  // namespace top_tb

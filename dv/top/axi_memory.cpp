// AXI4 memory model
#include "axi_memory.h"

#include <algorithm>
#include <cstring>

namespace top_tb {

namespace {

constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kSizeFullBeat = 5;
constexpr uint32_t kCacheModifiableBufferable = 3;

uint8_t fill_byte(uint64_t address) { return static_cast<uint8_t>(0xA5 ^ (address * 0x3B) ^ (address >> 9)); }

}  // namespace

void AxiMemory::read(uint64_t address, uint8_t *bytes, size_t length) const {
  while (length > 0) {
    const uint64_t page = address / kPageBytes;
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<uint64_t>(length, kPageBytes - offset);
    const auto found = pages_.find(page);
    if (found == pages_.end()) {
      for (size_t i = 0; i < chunk; ++i) bytes[i] = fill_byte(address + i);
    } else {
      std::memcpy(bytes, found->second.get() + offset, chunk);
    }
    address += chunk;
    bytes += chunk;
    length -= chunk;
  }
}

void AxiMemory::write(uint64_t address, const uint8_t *bytes, size_t length) {
  while (length > 0) {
    const uint64_t page = address / kPageBytes;
    const uint64_t offset = address % kPageBytes;
    const size_t chunk = std::min<uint64_t>(length, kPageBytes - offset);
    auto &frame = pages_[page];
    if (!frame) {
      frame.reset(new uint8_t[kPageBytes]);
      for (uint64_t i = 0; i < kPageBytes; ++i) frame[i] = fill_byte(page * kPageBytes + i);
    }
    std::memcpy(frame.get() + offset, bytes, chunk);
    address += chunk;
    bytes += chunk;
    length -= chunk;
  }
}

bool AxiMemory::idle() const {
  if (outstanding_reads_ != 0 || outstanding_writes_ != 0 || !write_beats_queue_.empty()) return false;
  return awaiting_data_.empty();
}

uint64_t AxiMemory::response_cycle(uint32_t id) const {
  const auto found = write_responses_.find(id);
  if (found == write_responses_.end() || found->second.empty()) return 0;
  return found->second.front().ready_cycle;
}

void AxiMemory::reset() {
  awaiting_data_.clear();
  write_beats_queue_.clear();
  write_responses_.clear();
  read_responses_.clear();
  b_id_ = -1;
  r_id_ = -1;
  r_presenting_ = false;
  stray_b_ = Stray{};
  stray_r_ = Stray{};
  injected_read_ = false;
  r_last_id_ = -1;
  aw_held_ = Address{};
  ar_held_ = Address{};
  w_held_ = false;
  outstanding_reads_ = 0;
  outstanding_writes_ = 0;
}

int AxiMemory::pick(const std::map<uint32_t, std::deque<Burst>> &queues, uint64_t cycle, bool any) {
  // Oldest ready burst, or any ready ID when reordering
  std::vector<uint32_t> ready;
  int oldest = -1;
  uint64_t oldest_serial = 0;
  for (const auto &[id, queue] : queues) {
    if (queue.empty() || queue.front().ready_cycle > cycle) continue;
    ready.push_back(id);
    if (oldest < 0 || queue.front().serial < oldest_serial) {
      oldest = static_cast<int>(id);
      oldest_serial = queue.front().serial;
    }
  }
  if (ready.empty()) return -1;
  if (config_.reorder || any) return static_cast<int>(ready[random_.below(ready.size())]);
  return oldest;
}

void AxiMemory::drive(Vtb &top, uint64_t cycle) {
  // Accept addresses. A policy needs the address, so it waits for a request held from last cycle.
  if (policy_) {
    const double scale = aw_held_.valid ? policy_(aw_held_.id, aw_held_.address).ready : 0.0;
    top.m_axi_awready = aw_held_.valid && random_.chance(config_.aw_ready * scale);
  } else {
    top.m_axi_awready = random_.chance(config_.aw_ready);
  }
  top.m_axi_arready = random_.chance(config_.ar_ready);
  if (injected_read_pending()) top.m_axi_arready = 0;

  // Grant a W beat
  double grant = config_.w_grant;
  if (!awaiting_data_.empty()) grant *= awaiting_data_.front().policy.ready;
  top.m_axi_wready = random_.chance(grant);
  if (hold_writes_) {
    top.m_axi_awready = 0;
    top.m_axi_wready = 0;
  }

  // Offer a write response
  if (b_id_ < 0 && !stray_b_.valid && random_.chance(config_.b_offer)) b_id_ = pick(write_responses_, cycle);
  if (b_id_ >= 0) {
    const Burst &burst = write_responses_[b_id_].front();
    top.m_axi_bvalid = 1;
    top.m_axi_bid = static_cast<CData>(burst.id);
    top.m_axi_bresp = static_cast<CData>(burst.response);
  } else {
    top.m_axi_bvalid = 0;
    top.m_axi_bid = static_cast<CData>(random_.bits(4));
    top.m_axi_bresp = static_cast<CData>(random_.bits(2));
  }

  // Offer the injected beat once no burst is on its way
  if (injected_read_ && !r_presenting_ && r_id_ < 0) stray_r_.valid = true;

  // Offer a read beat, sending a burst whole before another ID's burst starts
  if (!r_presenting_ && !stray_r_.valid) {
    if (config_.interleave && random_.chance(0.5)) {
      r_id_ = pick(read_responses_, cycle, true);
    } else if (r_id_ < 0) {
      r_id_ = pick(read_responses_, cycle);
    }
    if (r_id_ >= 0 && random_.chance(config_.r_grant)) r_presenting_ = true;
  }
  if (r_presenting_) {
    const Burst &burst = read_responses_[r_id_].front();
    const uint8_t *bytes = burst.data.data() + size_t{burst.done_beats} * kBeatBytes;
    for (int i = 0; i < 8; ++i) {
      std::memcpy(&top.m_axi_rdata[i], bytes + 4 * i, 4);
    }
    top.m_axi_rvalid = 1;
    top.m_axi_rid = static_cast<CData>(burst.id);
    top.m_axi_rresp = static_cast<CData>(burst.response);
    top.m_axi_rlast = burst.done_beats + 1 == burst.beats;
  } else {
    for (int i = 0; i < 8; ++i) top.m_axi_rdata[i] = static_cast<uint32_t>(random_.bits(32));
    top.m_axi_rvalid = 0;
    top.m_axi_rid = static_cast<CData>(random_.bits(4));
    top.m_axi_rresp = static_cast<CData>(random_.bits(2));
    top.m_axi_rlast = static_cast<CData>(random_.bits(1));
  }
  if (top.rst_n && (config_.stray > 0.0 || injected_read_pending())) drive_stray(top);
}

void AxiMemory::inject_read_beat(uint32_t id, uint32_t response, bool last) {
  stray_r_.id = id;
  stray_r_.response = response;
  stray_r_.last = last;
  for (uint32_t &word : stray_r_.data) word = static_cast<uint32_t>(random_.bits(32));
  injected_read_ = true;
}

void AxiMemory::drive_stray(Vtb &top) {
  // Writes never use ID 3 and reads never use IDs 0, 1 and 4, and IDs 5 to 15 are unused
  static constexpr uint32_t kWriteIds[] = {3, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  static constexpr uint32_t kReadIds[] = {0, 1, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
  if (config_.stray > 0.0 && !stray_b_.valid && b_id_ < 0 && random_.chance(config_.stray)) {
    stray_b_.valid = true;
    stray_b_.id = kWriteIds[random_.below(sizeof kWriteIds / sizeof kWriteIds[0])];
    stray_b_.response = static_cast<uint32_t>(random_.bits(2));
  }
  if (stray_b_.valid) {
    top.m_axi_bvalid = 1;
    top.m_axi_bid = static_cast<CData>(stray_b_.id);
    top.m_axi_bresp = static_cast<CData>(stray_b_.response);
  }

  // A stray read beat only comes between bursts, so that it never splits a burst of a real ID
  if (config_.stray > 0.0 && !stray_r_.valid && !r_presenting_ && r_id_ < 0 && random_.chance(config_.stray)) {
    stray_r_.valid = true;
    stray_r_.id = kReadIds[random_.below(sizeof kReadIds / sizeof kReadIds[0])];
    stray_r_.response = static_cast<uint32_t>(random_.bits(2));
    stray_r_.last = random_.bits(1) != 0;
    for (uint32_t &word : stray_r_.data) word = static_cast<uint32_t>(random_.bits(32));
  }
  if (stray_r_.valid) {
    for (int i = 0; i < 8; ++i) top.m_axi_rdata[i] = stray_r_.data[i];
    top.m_axi_rvalid = 1;
    top.m_axi_rid = static_cast<CData>(stray_r_.id);
    top.m_axi_rresp = static_cast<CData>(stray_r_.response);
    top.m_axi_rlast = stray_r_.last;
  }
}

void AxiMemory::sample_stray(const Vtb &top) {
  if (stray_b_.valid && top.m_axi_bready) {
    stray_b_.valid = false;
    ++stray_taken_;
  }
  if (stray_r_.valid && top.m_axi_rready) {
    stray_r_.valid = false;
    injected_read_ = false;
    ++stray_taken_;
  }
}

void AxiMemory::check_address(const Address &request, bool write, uint64_t cycle) {
  const char *channel = write ? "AW" : "AR";
  const uint64_t bytes = uint64_t{request.length + 1} * kBeatBytes;
  checker_.check(request.burst == kBurstIncr, "cycle %llu %s id %u address 0x%llx: burst type %u, not INCR",
                 static_cast<unsigned long long>(cycle), channel, request.id,
                 static_cast<unsigned long long>(request.address), request.burst);
  checker_.check(request.size == kSizeFullBeat, "cycle %llu %s id %u address 0x%llx: size %u, not 5",
                 static_cast<unsigned long long>(cycle), channel, request.id,
                 static_cast<unsigned long long>(request.address), request.size);
  checker_.check(request.address % kBeatBytes == 0, "cycle %llu %s id %u address 0x%llx: not beat aligned",
                 static_cast<unsigned long long>(cycle), channel, request.id,
                 static_cast<unsigned long long>(request.address));
  checker_.check(request.address % kPageBytes + bytes <= kPageBytes,
                 "cycle %llu %s id %u address 0x%llx, %u beats: crosses a 4 KB boundary",
                 static_cast<unsigned long long>(cycle), channel, request.id,
                 static_cast<unsigned long long>(request.address), request.length + 1);
  checker_.check(request.cache == kCacheModifiableBufferable && request.prot == 0,
                 "cycle %llu %s id %u: cache 0x%x prot %u, expected 0x3 and 0", static_cast<unsigned long long>(cycle),
                 channel, request.id, request.cache, request.prot);
}

uint32_t AxiMemory::error_response(bool write, uint32_t id, uint64_t low, uint64_t high) {
  for (ErrorRule &rule : errors_) {
    if (rule.write != write || rule.count == 0) continue;
    if (rule.id >= 0 && static_cast<uint32_t>(rule.id) != id) continue;
    if (high <= rule.low || low >= rule.high) continue;
    --rule.count;
    ++error_responses_;
    return rule.response;
  }
  return 0;
}

void AxiMemory::match_write_data(uint64_t cycle) {
  // Pair W beats with write addresses in order, also when data leads its address
  while (!awaiting_data_.empty() && !write_beats_queue_.empty()) {
    Burst &burst = awaiting_data_.front();
    const WriteBeat beat = write_beats_queue_.front();
    write_beats_queue_.pop_front();
    burst.data.insert(burst.data.end(), beat.data.begin(), beat.data.end());
    ++burst.done_beats;
    const bool full = burst.done_beats == burst.beats;
    if (!full && !beat.last) continue;
    checker_.check(full == beat.last, "cycle %llu W id %u address 0x%llx: WLAST on beat %u of %u",
                   static_cast<unsigned long long>(cycle), burst.id, static_cast<unsigned long long>(burst.address),
                   beat.last ? burst.done_beats : burst.beats + 1, burst.beats);

    // Pad a short burst so that the write keeps its length
    burst.data.resize(size_t{burst.beats} * kBeatBytes, 0);
    burst.ready_cycle = std::max(beat.cycle, burst.issue_cycle) + config_.write_latency + burst.policy.extra_latency;
    burst.done_beats = 0;
    write_responses_[burst.id].push_back(std::move(burst));
    awaiting_data_.pop_front();
  }
}

void AxiMemory::sample(const Vtb &top, uint64_t cycle) {
  sample_stray(top);

  // Hold AW, W and AR stable until accepted
  Address aw;
  aw.valid = top.m_axi_awvalid;
  aw.id = top.m_axi_awid;
  aw.address = top.m_axi_awaddr;
  aw.length = top.m_axi_awlen;
  aw.size = top.m_axi_awsize;
  aw.burst = top.m_axi_awburst;
  aw.cache = top.m_axi_awcache;
  aw.prot = top.m_axi_awprot;
  if (aw_held_.valid) {
    checker_.check(aw.valid && aw == aw_held_, "cycle %llu: AW request changed or dropped before AWREADY",
                   static_cast<unsigned long long>(cycle));
  }
  Address ar;
  ar.valid = top.m_axi_arvalid;
  ar.id = top.m_axi_arid;
  ar.address = top.m_axi_araddr;
  ar.length = top.m_axi_arlen;
  ar.size = top.m_axi_arsize;
  ar.burst = top.m_axi_arburst;
  ar.cache = top.m_axi_arcache;
  ar.prot = top.m_axi_arprot;
  if (ar_held_.valid) {
    checker_.check(ar.valid && ar == ar_held_, "cycle %llu: AR request changed or dropped before ARREADY",
                   static_cast<unsigned long long>(cycle));
  }
  std::array<uint32_t, 8> w_data;
  for (int i = 0; i < 8; ++i) w_data[i] = top.m_axi_wdata[i];
  if (w_held_) {
    checker_.check(top.m_axi_wvalid && w_data == w_held_data_ && bool(top.m_axi_wlast) == w_held_last_,
                   "cycle %llu: W beat changed or dropped before WREADY", static_cast<unsigned long long>(cycle));
  }

  // Write address
  const bool aw_fire = aw.valid && top.m_axi_awready;
  if (aw_fire) {
    check_address(aw, true, cycle);
    Burst burst;
    burst.serial = serial_++;
    burst.write = true;
    burst.id = aw.id;
    burst.address = aw.address;
    burst.beats = aw.length + 1;
    burst.issue_cycle = cycle;
    burst.response = error_response(true, aw.id, burst.address, burst.end());
    if (policy_) burst.policy = policy_(aw.id, aw.address);
    ++outstanding_writes_;
    checker_.check(outstanding_writes_ <= kWritesMax, "cycle %llu: %u writes outstanding, more than %u",
                   static_cast<unsigned long long>(cycle), outstanding_writes_, kWritesMax);
    if (observer_) observer_->write_issued(burst, cycle);
    for (MemoryObserver *watcher : watchers_) watcher->write_issued(burst, cycle);
    awaiting_data_.push_back(std::move(burst));
  }
  aw_held_ = aw;
  aw_held_.valid = aw.valid && !aw_fire;

  // Write data
  const bool w_fire = top.m_axi_wvalid && top.m_axi_wready;
  if (w_fire) {
    checker_.check(top.m_axi_wstrb == 0xFFFFFFFFu, "cycle %llu: WSTRB 0x%08x, not all ones",
                   static_cast<unsigned long long>(cycle), top.m_axi_wstrb);
    WriteBeat beat;
    std::memcpy(beat.data.data(), w_data.data(), kBeatBytes);
    beat.last = top.m_axi_wlast;
    beat.cycle = cycle;
    write_beats_queue_.push_back(beat);
    ++write_beats_;
  }
  w_held_ = top.m_axi_wvalid && !w_fire;
  w_held_data_ = w_data;
  w_held_last_ = top.m_axi_wlast;
  match_write_data(cycle);

  // Write response
  if (b_id_ >= 0 && top.m_axi_bready) {
    auto &queue = write_responses_[b_id_];
    Burst burst = std::move(queue.front());
    queue.pop_front();
    b_id_ = -1;

    // Store the data even with an error response, so that a marked frame keeps its content
    write(burst.address, burst.data.data(), burst.data.size());
    --outstanding_writes_;
    if (observer_) observer_->write_completed(burst, cycle);
    for (MemoryObserver *watcher : watchers_) watcher->write_completed(burst, cycle);
  }

  // Take the read data with the address, so that a write answered later is not seen
  const bool ar_fire = ar.valid && top.m_axi_arready;
  if (ar_fire) {
    check_address(ar, false, cycle);
    Burst burst;
    burst.serial = serial_++;
    burst.id = ar.id;
    burst.address = ar.address;
    burst.beats = ar.length + 1;
    burst.issue_cycle = cycle;
    burst.ready_cycle = cycle + config_.read_latency;
    burst.response = error_response(false, ar.id, burst.address, burst.end());
    burst.data.resize(size_t{burst.beats} * kBeatBytes);
    read(burst.address, burst.data.data(), burst.data.size());
    ++outstanding_reads_;
    checker_.check(outstanding_reads_ <= kReadsMax, "cycle %llu: %u reads outstanding, more than %u",
                   static_cast<unsigned long long>(cycle), outstanding_reads_, kReadsMax);
    if (observer_) observer_->read_issued(burst, cycle);
    for (MemoryObserver *watcher : watchers_) watcher->read_issued(burst, cycle);
    read_responses_[burst.id].push_back(std::move(burst));
  }
  ar_held_ = ar;
  ar_held_.valid = ar.valid && !ar_fire;

  // Read data
  if (r_presenting_ && top.m_axi_rready) {
    r_presenting_ = false;
    ++read_beats_;
    auto &queue = read_responses_[r_id_];
    Burst &burst = queue.front();
    if (r_last_id_ >= 0 && r_last_id_ != r_id_ && !read_responses_[r_last_id_].empty() &&
        read_responses_[r_last_id_].front().done_beats > 0) {
      ++interleaved_beats_;
    }
    r_last_id_ = r_id_;
    if (++burst.done_beats == burst.beats) {
      Burst done = std::move(burst);
      queue.pop_front();
      r_id_ = -1;
      --outstanding_reads_;
      if (observer_) observer_->read_completed(done, cycle);
    for (MemoryObserver *watcher : watchers_) watcher->read_completed(done, cycle);
    }
  }
}

}  // namespace top_tb

// Frame sequencing reference

#include "ref_frame_seq.h"

namespace ref_seq {

namespace {

int tag_of(int buffer) { return buffer == 0 ? kTagCubeA : kTagCubeB; }

}  // namespace

uint32_t SequencerModel::locks_of(const hr::Descriptor &desc) {
  // Table numbers: range window 0, Doppler window 1, RX calibration 2, virtual array 3, antenna 4
  uint32_t bits = 0;
  bits |= 1u << (0 * 2 + (desc.bank_range_window ? 1 : 0));
  bits |= 1u << (1 * 2 + (desc.bank_doppler_window ? 1 : 0));
  bits |= 1u << (2 * 2 + (desc.bank_rx_cal ? 1 : 0));
  bits |= 1u << (3 * 2 + (desc.bank_va_cal ? 1 : 0));
  bits |= 1u << (4 * 2 + (desc.bank_antenna ? 1 : 0));
  return bits;
}

void SequencerModel::reset() {
  for (int b = 0; b < 2; ++b) {
    owner_[b] = kFree;
    ctx_open_[b] = false;
    ctx_triggers_[b] = 0;
  }
  older_ = 0;
  newest_ = 0;
  newest_valid_ = false;
  post_valid_ = false;
  doppler_done_ = false;
  report_done_ = false;
  consumer_ = 0;
  last_valid_ = false;
  frame_number_ = 0;
  restart_ = true;
  abort_ = false;
  abort_age_ = 0;
  abort_done_ = true;
  mem_idle_q_ = false;
  units_idle_q_ = false;
  units_idle_s2_q_ = false;
  frame_start_q_ = false;
  trigger_q_ = false;
  out_ = Outputs{};
}

Decision SequencerModel::step(const Inputs &in) {
  Decision decision = Decision::kNone;

  // Locks as the state stands before the edge
  uint32_t locked = 0;
  for (int b = 0; b < 2; ++b) {
    if (owner_[b] != kFree) locked |= locks_of(buffer_desc_[b]);
  }
  const uint32_t count = (in.producer - consumer_) & 7;
  for (uint32_t step = 0; step < count && step < 4; ++step) {
    const uint32_t entry = (consumer_ + step) & 3;
    locked |= locks_of(hr::decode_descriptor(in.words[entry]));
  }

  // Frame start, taken one cycle after the pulse
  const bool accept = frame_start_q_ && in.enable && !abort_;
  const bool free0 = owner_[0] == kFree;
  const bool free1 = owner_[1] == kFree;
  const int take_buffer = free0 ? 0 : 1;
  const int take_ctx = ctx_open_[0] ? 1 : 0;
  const bool resources = (free0 || free1) && !(ctx_open_[0] && ctx_open_[1]);
  const bool ring_empty = count == 0;
  const uint32_t head = consumer_ & 3;
  const hr::Descriptor head_desc = hr::decode_descriptor(in.words[head]);
  const bool head_ok = hr::descriptor_valid(head_desc, limits_);
  const bool repeat_ok = last_valid_ && buffer_desc_[last_buffer_].repeat;
  const bool load_ring = accept && resources && !ring_empty && head_ok;
  const bool refuse = accept && resources && !ring_empty && !head_ok;
  const bool load_repeat = accept && resources && ring_empty && repeat_ok;
  const bool load = load_ring || load_repeat;
  const bool skip = accept && (!resources || (ring_empty && !repeat_ok));
  const uint32_t number = restart_ ? in.expected_frame & 0xFFFF : (frame_number_ + 1) & 0xFFFF;
  const hr::Descriptor new_desc = ring_empty ? buffer_desc_[last_buffer_] : head_desc;
  if (frame_start_q_ && !accept) decision = Decision::kIgnored;
  if (load_ring) decision = Decision::kLoad;
  if (load_repeat) decision = Decision::kRepeat;
  if (refuse) decision = Decision::kRefused;
  if (skip) decision = resources ? Decision::kSkipEmpty : Decision::kSkipNoBuffer;

  // Oldest ingest buffer whose frame has passed the cube writer
  const int candidate = owner_[older_] == kIngest ? older_ : 1 - older_;
  const bool candidate_open = (ctx_open_[0] && ctx_buffer_[0] == candidate) ||
                              (ctx_open_[1] && ctx_buffer_[1] == candidate);
  const bool post_go = !abort_ && !post_valid_ && owner_[candidate] == kIngest &&
                       !candidate_open && in.readable[tag_of(candidate)];
  const uint32_t candidate_groups = buffer_desc_[candidate].kept_bins / 16;

  // Release once every group tag, the reads and the header are done
  bool groups_ready = true;
  const uint32_t post_groups = buffer_desc_[post_buffer_].kept_bins / 16;
  for (uint32_t g = 0; g < post_groups && g < kGroupsMax; ++g) {
    groups_ready = groups_ready && in.readable[kTagGroupBase + g];
  }
  // A frame whose header was answered is done, even when an abort has started since
  const bool release = post_valid_ && doppler_done_ && report_done_ && groups_ready;
  // The abort ends once the port and the post units were idle in one cycle, at least three
  // cycles after it started
  const bool abort_finish = abort_ && abort_age_ == 3 && mem_idle_q_ && units_idle_s2_q_;

  // Triggers go to the newest open context up to its chirp count
  const bool trigger_counted = trigger_q_ && !abort_ && !load && newest_valid_ &&
                               ctx_open_[newest_] &&
                               ctx_triggers_[newest_] < buffer_desc_[ctx_buffer_[newest_]].chirps();

  // Pulses of the next cycle
  Outputs next;
  next.open_pulse = 0;
  next.trigger_out = trigger_q_ && !abort_;
  next.post_start = post_go;
  next.frame_done = release;
  next.skipped = skip;
  next.refused = refuse;
  next.abort_done_pulse = abort_finish;
  next.locked = locked;
  if (load) {
    next.open_pulse = 1u << take_ctx;
    next.tag_open[tag_of(take_buffer)] = true;
    next.tag_open[take_buffer == 0 ? kTagRawA : kTagRawB] = true;
  }
  if (post_go) {
    next.tag_open[kTagReport] = true;
    for (uint32_t g = 0; g < candidate_groups && g < kGroupsMax; ++g) {
      next.tag_open[kTagGroupBase + g] = true;
    }
  }

  // Step ownership and contexts
  if (abort_finish) {
    owner_[0] = owner_[1] = kFree;
    ctx_open_[0] = ctx_open_[1] = false;
    newest_valid_ = false;
    post_valid_ = false;
    doppler_done_ = false;
    report_done_ = false;
  } else {
    if (trigger_counted) ctx_triggers_[newest_]++;
    if (in.eof_valid && !abort_) ctx_open_[in.eof_ctx] = false;
    if (post_valid_ && in.doppler_done) doppler_done_ = true;
    if (post_valid_ && in.report_done) report_done_ = true;
    if (release) {
      owner_[post_buffer_] = kFree;
      post_valid_ = false;
    }
    const uint32_t other_before = owner_[1 - take_buffer];
    if (post_go) {
      owner_[candidate] = kPost;
      post_valid_ = true;
      post_buffer_ = candidate;
      spare_ = in.spare_base;
      doppler_done_ = false;
      report_done_ = false;
    }
    if (load) {
      owner_[take_buffer] = kIngest;
      const bool other_waits = other_before == kIngest && !(post_go && candidate == 1 - take_buffer);
      older_ = other_waits ? 1 - take_buffer : take_buffer;
      ctx_open_[take_ctx] = true;
      ctx_buffer_[take_ctx] = take_buffer;
      ctx_triggers_[take_ctx] = trigger_q_ ? 1 : 0;
      newest_ = take_ctx;
      newest_valid_ = true;
      buffer_desc_[take_buffer] = new_desc;
      buffer_frame_[take_buffer] = number;
      buffer_base_[take_buffer] = take_buffer == 0 ? in.cube_a_base : in.cube_b_base;
    }
  }

  // Step the ring, numbering and abort
  if (accept) {
    frame_number_ = number;
    restart_ = false;
    abort_done_ = false;
  }
  if (load_ring || refuse) consumer_ = (consumer_ + 1) & 7;
  if (load) {
    last_valid_ = true;
    last_buffer_ = take_buffer;
  }
  const bool abort_before = abort_;
  if (abort_before && abort_age_ != 3) abort_age_++;
  if (in.abort_request && !abort_before) abort_ = true;
  if (abort_finish) {
    abort_ = false;
    abort_age_ = 0;
    abort_done_ = true;
    consumer_ = in.producer & 7;
    last_valid_ = false;
    restart_ = true;
  }
  frame_start_q_ = in.frame_start;
  trigger_q_ = in.chirp_trigger;
  mem_idle_q_ = in.mem_idle;
  units_idle_s2_q_ = units_idle_q_;
  units_idle_q_ = in.units_idle;

  // Present the new state
  for (int c = 0; c < 2; ++c) {
    next.ctx_open[c] = ctx_open_[c];
    next.ctx_frame[c] = buffer_frame_[ctx_buffer_[c]];
    next.ctx_triggers[c] = ctx_triggers_[c];
    next.ctx_base[c] = buffer_base_[ctx_buffer_[c]];
    next.ctx_tag[c] = tag_of(ctx_buffer_[c]);
    next.ctx_desc[c] = buffer_desc_[ctx_buffer_[c]];
  }
  for (int b = 0; b < 2; ++b) next.owner[b] = owner_[b];
  next.post_busy = post_valid_;
  next.post_desc = buffer_desc_[post_buffer_];
  next.post_base = buffer_base_[post_buffer_];
  next.post_tag = tag_of(post_buffer_);
  next.post_spare = spare_;
  next.post_frame = buffer_frame_[post_buffer_];
  next.abort_active = abort_;
  next.abort_done = abort_done_;
  next.consumer = consumer_;
  next.frame_number = frame_number_;
  out_ = next;
  return decision;
}

}  // namespace ref_seq

// Event-building reference for the chirp aligner testbench

#include "ref_aligner.h"

#include <algorithm>
#include <cstdio>

namespace ref_aligner {

namespace {

std::string describe(int frame, int chirp, const char *what) {
  char text[160];
  std::snprintf(text, sizeof text, "frame %d chirp %d: %s", frame, chirp, what);
  return text;
}

// Cycle at which a frame-end timer runs out
int64_t frame_expiry(const Frame &frame, const Allowance &allowance, std::vector<std::string> *ambiguous,
                     int index) {
  std::vector<int64_t> restarts{frame.open_cycle};
  for (int64_t trigger : frame.triggers) {
    if (trigger >= frame.open_cycle) restarts.push_back(trigger);
  }
  std::sort(restarts.begin(), restarts.end());
  for (size_t i = 0; i < restarts.size(); i++) {
    int64_t expiry = restarts[i] + frame.frame_timeout;
    if (i + 1 < restarts.size() && restarts[i + 1] <= expiry) {
      if (expiry - restarts[i + 1] < allowance.margin) {
        ambiguous->push_back(describe(index, -1, "trigger too close to the frame-end timeout"));
      }
      continue;
    }
    if (i + 1 < restarts.size() && restarts[i + 1] - expiry < allowance.margin) {
      ambiguous->push_back(describe(index, -1, "trigger too close to the frame-end timeout"));
    }
    return expiry;
  }
  return kNever;
}

int64_t blocked_between(const Observed &observed, int64_t from, int64_t to) {
  const auto &prefix = observed.blocked_prefix;
  if (prefix.empty() || to <= from) return 0;
  auto at = [&](int64_t cycle) {
    if (cycle < 0) return int64_t{0};
    if (cycle >= static_cast<int64_t>(prefix.size())) return prefix.back();
    return prefix[cycle];
  };
  return at(to) - at(from);
}

// Cycle by which every beat accepted on the line before a stamp had been taken by the aligner
int64_t drained_by(const Observed &observed, int64_t stamp) {
  int64_t latest = 0;
  for (const auto &beats : observed.taken) {
    auto after = std::lower_bound(beats.begin(), beats.end(), std::make_pair(stamp, int64_t{-1}));
    if (after != beats.begin()) latest = std::max(latest, std::prev(after)->second);
  }
  return latest;
}

}  // namespace

// Apply the rules of the interface specification, section Event building, to the cycles at which
// beats crossed the aligner input. A close follows its cause by a few pipeline cycles, and an
// opening can wait for the readout of the chirp three before, so each close is known only within a
// window. A header or trailer inside the window of its chirp is reported as ambiguous, so that a
// test with too little timing margin fails instead of guessing.
Result evaluate(const std::vector<Frame> &frames, const std::vector<Fragment> &fragments,
                const Observed &observed, int ports, const Allowance &allowance) {
  Result result;
  result.late_per_port.assign(ports, 0);
  result.outcomes.assign(fragments.size(), Outcome::Missing);

  // Number every chirp in sequence order across frames
  std::vector<int> base(frames.size());
  int total = 0;
  for (size_t f = 0; f < frames.size(); f++) {
    base[f] = total;
    total += frames[f].chirps;
    result.chirps.emplace_back(frames[f].chirps);
  }
  std::vector<int> frame_of(total), chirp_of(total);
  for (size_t f = 0; f < frames.size(); f++) {
    for (int c = 0; c < frames[f].chirps; c++) {
      frame_of[base[f] + c] = static_cast<int>(f);
      chirp_of[base[f] + c] = c;
    }
  }

  // Find the first fragment of every chirp and MMIC; later ones are duplicates
  std::vector<size_t> order;
  for (size_t i = 0; i < fragments.size(); i++) {
    if (fragments[i].header != kNever) order.push_back(i);
  }
  std::stable_sort(order.begin(), order.end(),
                   [&](size_t a, size_t b) { return fragments[a].header < fragments[b].header; });
  std::vector<int64_t> first_header(total + 1, kNever);
  std::vector<int64_t> first_stamp(total + 1, kNever);
  std::vector<std::vector<int>> first(total, std::vector<int>(ports, -1));
  std::vector<bool> duplicate(fragments.size(), false);
  for (size_t i : order) {
    const Fragment &fragment = fragments[i];
    int s = base[fragment.frame] + fragment.chirp;
    first_header[s] = std::min(first_header[s], fragment.header);
    first_stamp[s] = std::min(first_stamp[s], fragment.header_stamp);
    if (first[s][fragment.port] < 0) {
      first[s][fragment.port] = static_cast<int>(i);
    } else {
      duplicate[i] = true;
    }
  }

  // A chirp opens at its own first header or when any later chirp opens
  std::vector<int64_t> later_header(total + 1, kNever);
  for (int s = total - 1; s >= 0; s--) later_header[s] = std::min(first_header[s], later_header[s + 1]);

  // The deadline runs from the earliest line stamp of a header of the chirp or a later one
  std::vector<int64_t> later_stamp(total + 1, kNever);
  for (int s = total - 1; s >= 0; s--) later_stamp[s] = std::min(first_stamp[s], later_stamp[s + 1]);

  std::vector<int64_t> expiry(frames.size());
  for (size_t f = 0; f < frames.size(); f++) {
    expiry[f] = frame_expiry(frames[f], allowance, &result.ambiguous, static_cast<int>(f));
  }

  std::vector<int64_t> open_lo(total), open_hi(total), close_lo(total), close_hi(total), close_seen(total);
  for (int s = 0; s < total; s++) {
    int f = frame_of[s];
    int c = chirp_of[s];
    const Frame &frame = frames[f];
    Chirp &chirp = result.chirps[f][c];

    // Opening, delayed at most until the slot of the chirp three before is read out
    open_lo[s] = later_header[s];
    open_hi[s] = later_header[s];
    if (later_header[s] != kNever) {
      if (s > 0) {
        open_lo[s] = std::max(open_lo[s], open_lo[s - 1]);
        open_hi[s] = std::max(open_hi[s], open_hi[s - 1]);
      }
      if (s >= 3) {
        int64_t readout = observed.readout_end[frame_of[s - 3]][chirp_of[s - 3]];
        open_lo[s] = std::max(open_lo[s], close_lo[s - 3]);
        open_hi[s] = std::max(open_hi[s], std::max(readout, close_seen[s - 3]) + allowance.close);
      }
    }

    // All fragments ended, closed once every beat stamped up to the last trailer has reached the builder
    int64_t all_ended = 0;
    int64_t last_trailer_stamp = 0;
    for (int port = 0; port < ports; port++) {
      int index = first[s][port];
      if (index < 0 || fragments[index].trailer == kNever) {
        all_ended = kNever;
        break;
      }
      all_ended = std::max(all_ended, fragments[index].trailer);
      last_trailer_stamp = std::max(last_trailer_stamp, fragments[index].trailer_stamp);
    }

    // A header of one of the next two chirps is decided only once its chirp opens, which can wait
    // for the readout of the chirp three before it, and every later beat of its port waits with it
    auto decided_by = [&](int64_t stamp) {
      int64_t latest = 0;
      for (int ahead = s + 1; ahead <= s + 2 && ahead < total; ahead++) {
        for (int port = 0; port < ports; port++) {
          int index = first[ahead][port];
          if (index < 0 || fragments[index].header_stamp >= stamp) continue;
          int64_t decided = fragments[index].header + allowance.header;
          if (ahead >= 3) {
            int64_t readout = observed.readout_end[frame_of[ahead - 3]][chirp_of[ahead - 3]];
            decided = std::max(decided, std::max(readout, close_seen[ahead - 3]) + allowance.close);
          }
          latest = std::max(latest, decided);
        }
      }
      return latest;
    };
    int64_t settled = all_ended == kNever ? kNever
                                          : std::max({all_ended, drained_by(observed, last_trailer_stamp + 1),
                                                      decided_by(last_trailer_stamp + 1)});

    // Cutoff, the deadline or the first header stamp of a chirp three or more places later,
    // closed once every beat stamped before it has reached the builder
    int64_t deadline = later_stamp[s] == kNever ? kNever : later_stamp[s] + frame.chirp_timeout;
    int64_t reuse = s + 3 < total ? later_stamp[s + 3] : kNever;
    int64_t cutoff = std::min(deadline, reuse);
    chirp.deadline = cutoff;
    int64_t timer_lo = kNever;
    int64_t timer_hi = kNever;
    if (cutoff != kNever && open_lo[s] != kNever) {
      timer_lo = std::max(cutoff, open_lo[s]);
      timer_hi = std::max({cutoff, open_hi[s], drained_by(observed, cutoff) + allowance.end, decided_by(cutoff)});
    }

    // The frame-end timer cuts the chirp at the block
    int64_t force = kNever;

    // A chirp never triggered in its frame can receive no fragment once a later frame has opened,
    // because the ingress refuses its headers. The block closes such a chirp as empty without
    // opening it; the outcome is the one the sequence rules give, only earlier.
    if (c >= static_cast<int>(frame.triggers.size()) && f + 1 < static_cast<int>(frames.size())) {
      force = std::min(force, frames[f + 1].open_cycle);
    }
    int64_t cut = std::min(force, expiry[f]);
    int64_t exact_lo = std::min(all_ended, timer_lo);
    int64_t exact_hi = std::min(settled == kNever ? kNever : settled + allowance.end, timer_hi);
    int64_t previous_lo = s > 0 ? close_lo[s - 1] : 0;
    int64_t previous_hi = s > 0 ? close_hi[s - 1] : 0;
    int64_t previous_seen = s > 0 ? close_seen[s - 1] : 0;

    // Closes decided by stamps alone, and closes cut at the block
    bool exact = false;
    if (exact_hi != kNever && exact_hi + allowance.close < cut) {
      exact = true;
      chirp.complete = all_ended != kNever && all_ended <= timer_lo;
      close_lo[s] = std::max(previous_lo, exact_lo);
      close_hi[s] = std::max(previous_hi, exact_hi) + allowance.close;
    } else if (exact_lo == kNever || exact_lo > cut + allowance.close) {
      close_lo[s] = std::max(previous_lo, cut);
      close_hi[s] = std::max(previous_hi, cut) + allowance.close;
    } else {
      result.ambiguous.push_back(describe(f, c, "deadline or fragment ends too close to another close cause"));
      close_lo[s] = std::max(previous_lo, std::min(exact_lo, cut));
      close_hi[s] = std::max(previous_hi, std::max(exact_hi == kNever ? cut : exact_hi, cut)) + allowance.close;
    }
    if (close_lo[s] >= kNever) {
      result.timing.push_back(describe(f, c, "no rule ever closes this chirp"));
      close_lo[s] = kNever;
    }

    // Check the observed close against the window of the rules
    int64_t seen = observed.close[f][c];
    close_seen[s] = seen;
    if (seen == kNever) {
      result.timing.push_back(describe(f, c, "never closed"));
    } else if (seen < close_lo[s]) {
      char text[96];
      std::snprintf(text, sizeof text, "closed at %lld, before the earliest cause at %lld", (long long)seen,
                    (long long)close_lo[s]);
      result.timing.push_back(describe(f, c, text));
    } else {
      int64_t limit = std::max(close_hi[s], previous_seen + allowance.close) +
                      blocked_between(observed, close_lo[s], seen);
      if (seen > limit) {
        char text[96];
        std::snprintf(text, sizeof text, "closed at %lld, later than the latest cause at %lld",
                      (long long)seen, (long long)limit);
        result.timing.push_back(describe(f, c, text));
      }
    }
    int64_t window_hi = std::max(close_hi[s], seen == kNever ? close_hi[s] : seen);
    chirp.close_lo = close_lo[s];
    chirp.close_hi = window_hi;

    // Decide every fragment of the chirp
    for (int port = 0; port < ports; port++) {
      int index = first[s][port];
      if (index < 0) continue;
      const Fragment &fragment = fragments[index];
      bool in_time = fragment.trailer_stamp != kNever && fragment.trailer_stamp < cutoff;
      Outcome outcome;
      if (exact && cutoff != kNever && fragment.header_stamp < cutoff) {
        // Taken before the close, because the close waits for every beat stamped before the cutoff
        chirp.opened = true;
        outcome = fragment.good && in_time ? Outcome::Good : Outcome::Missing;
      } else if (exact && cutoff != kNever) {
        // Late by its stamp, whether it reached the aligner before the close or after it
        outcome = Outcome::Late;
      } else if (fragment.header > window_hi) {
        outcome = Outcome::Late;
      } else if (fragment.header + allowance.header < close_lo[s]) {
        chirp.opened = true;
        if (cutoff != kNever && fragment.header_stamp >= cutoff) {
          outcome = Outcome::Late;
        } else if (exact) {
          outcome = fragment.good && in_time ? Outcome::Good : Outcome::Missing;
        } else if (fragment.trailer != kNever && fragment.trailer < close_lo[s]) {
          // The trailer reached the aligner before the earliest cause of the cut, so before the close
          outcome = fragment.good && in_time ? Outcome::Good : Outcome::Missing;
        } else if (fragment.trailer == kNever || fragment.trailer > window_hi) {
          outcome = Outcome::Missing;
        } else if (!fragment.good || !in_time) {
          outcome = Outcome::Missing;
        } else {
          result.ambiguous.push_back(describe(f, c, "trailer too close to the close"));
          outcome = Outcome::Missing;
        }
      } else {
        result.ambiguous.push_back(describe(f, c, "header too close to the close"));
        outcome = Outcome::Late;
      }
      result.outcomes[index] = outcome;
      if (outcome == Outcome::Good) chirp.good_mask |= 1u << port;
    }
  }

  // Duplicates at the aligner are dropped and counted with the late fragments
  for (size_t i = 0; i < fragments.size(); i++) {
    if (fragments[i].header == kNever) continue;
    if (duplicate[i]) result.outcomes[i] = Outcome::Late;
    if (result.outcomes[i] == Outcome::Late) result.late_per_port[fragments[i].port]++;
  }
  return result;
}

}  // namespace ref_aligner
